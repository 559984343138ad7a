"""Floating-point model of the channel and the receive loops."""

import math

import numpy as np

import cvt_code
import cvt_decoder
import cvt_demap
import cvt_fer
import cvt_model

SAMPLES_PER_SYMBOL = cvt_model.SAMPLES_PER_SYMBOL
LUISE_BLOCK = 512


# Channel

def rail_energy(log2f):
    """Energy per rail and symbol of the model's transmit waveform (unit-energy RRC, unity interpolators)."""
    return float(1 << log2f)


def add_awgn(samples, ebn0_db, log2f, rng, energy=None):
    """Complex white noise for an Eb/N0 per information bit (coded bits carry Eb * 175/256)."""
    if energy is None:
        energy = rail_energy(log2f)
    n0 = energy / (10 ** (ebn0_db / 10) * cvt_fer.CODE_RATE)
    sigma = np.sqrt(n0 / 2)
    return samples + sigma * (rng.standard_normal(len(samples)) + 1j * rng.standard_normal(len(samples)))


def frequency_offset(samples, offset, ramp=0.0, phase=0.0, start=0):
    """Carrier offset in cycles per sample with a Doppler ramp in cycles per sample squared."""
    n = np.arange(len(samples)) + start
    return samples * np.exp(2j * np.pi * (offset * n + 0.5 * ramp * n * n) + 1j * phase)


def fractional_resample(samples, positions, taps=48, beta=9.0):
    """Band-limited interpolation of samples at real-valued positions (Kaiser-windowed sinc)."""
    half = taps // 2
    base = np.floor(positions).astype(np.int64)
    frac = positions - base
    offsets = np.arange(-half + 1, half + 1)
    index = base[:, None] + offsets[None, :]
    distance = offsets[None, :] - frac[:, None]
    window = np.i0(beta * np.sqrt(np.clip(1 - (distance / (half + 0.5)) ** 2, 0, 1))) / np.i0(beta)
    kernel = np.sinc(distance) * window
    padded = np.concatenate([np.zeros(half), samples, np.zeros(half + 1)])
    values = padded[np.clip(index + half, 0, len(padded) - 1)]
    return (values * kernel).sum(axis=1)


def plant_delay(samples, delay, ppm=0.0, length=None):
    """Receiver sample k sees transmit time (k - delay) * (1 + ppm * 1e-6).

    A transmit sample launched at L therefore reaches the receiver at L / (1 + ppm * 1e-6) + delay.
    """
    if length is None:
        length = int(np.ceil(len(samples) / (1 + ppm * 1e-6) + delay))
    positions = (np.arange(length) - delay) * (1 + ppm * 1e-6)
    return fractional_resample(samples, positions)


def compress(samples, saturation, smoothness=2.0):
    """Rapp amplifier model, amplitude limited softly to `saturation`."""
    magnitude = np.abs(samples)
    gain = 1 / (1 + (magnitude / saturation) ** (2 * smoothness)) ** (1 / (2 * smoothness))
    return samples * gain


def skip_sample(samples, index):
    return np.delete(samples, index)


def stuff_sample(samples, index):
    return np.insert(samples, index, samples[index])


def power_step(samples, index, step_db):
    gain = np.ones(len(samples))
    gain[index:] = 10 ** (step_db / 20)
    return samples * gain


def phase_slip(samples, index, degrees=180.0):
    out = samples.copy()
    out[index:] *= np.exp(1j * np.deg2rad(degrees))
    return out


# Matched filter

def matched_filter(samples):
    """RRC matched filter at four samples per symbol; output index n + 16 carries input n's peak."""
    return np.convolve(samples, cvt_model.rrc_taps())


# AGC

def agc(samples, mu=0.1, reference=0.5, start_gain=1.0, limit=32767 / 16384, delay=2, gains=None):
    """Multiplicative AGC on |L| + 0.3125|S| of its own output, step limited to +-0.5.

    Full scale 1.0 is 16,384 codes and the output saturates at 16 bits. The update from sample n
    takes effect from sample n + delay.
    """
    out = np.empty_like(samples)
    gain = start_gain
    steps = [0.0] * delay
    for n, x in enumerate(samples):
        y = gain * x
        y = complex(min(limit, max(-limit, y.real)), min(limit, max(-limit, y.imag)))
        out[n] = y
        if gains is not None:
            gains.append(gain)
        a, b = abs(y.real), abs(y.imag)
        step = mu * (reference - (max(a, b) + 0.3125 * min(a, b)))
        steps.append(min(0.5, max(-0.5, step)))
        gain *= 1 + steps.pop(0)
    return out


def signal_steps(samples, reference=0.5, high=1.0, low=0.53125):
    """Indices of the AGC output where signal_step pulses: the average of the magnitude estimate
    (a <- a + (m - a) / 16) rises above high after it has been below low. Reset disarms."""
    average = reference
    armed = False
    steps = []
    for n, m in enumerate(magnitude_estimate(np.asarray(samples))):
        average += (m - average) / 16
        if armed and average > high:
            steps.append(n)
            armed = False
        elif not armed and average < low:
            armed = True
    return steps


def gain_steps(gains, block=256, drop_db=1.5, hold=1024):
    """Indices where the AGC gain, averaged in dB over a block of samples, has fallen by more than drop_db
    against the block two before; at most one step every hold samples. A step of input power shows as a
    lasting fall of the gain, where the envelope of a steady signal only makes it flicker."""
    levels = 20 * np.log10(np.maximum(np.abs(np.asarray(gains)), 1e-12))
    steps = []
    means = []
    for end in range(block, len(levels) + 1, block):
        means.append(levels[end - block:end].mean())
        if len(means) >= 3 and means[-3] - means[-1] > drop_db and (not steps or end - 1 - steps[-1] >= hold):
            steps.append(end - 1)
    return steps


MF_TAPS_HALF = [4, 25, 18, -18, -48, -28, 48, 122, 107, -41, -253, -352, -158, 387, 1136, 1788, 2047]


def decimate(samples, times, log2f):
    """Halfband decimation by F; each stage output stands for the centre of its 11-tap delay line."""
    taps = cvt_model.design_halfband() / 2
    for _ in range(log2f):
        filtered = np.convolve(samples, taps)[:len(samples)]
        samples = filtered[1::2]
        times = times[1::2] - 5 * (times[1] - times[0])
    return samples, times


def design_matched_filter(samples):
    """The front end's 33-tap matched filter; output n stands for input n - 16.

    The input is in AGC units (1.0 = 16,384 codes) and the output in Q1.15 (1.0 = 32,768 codes), so the
    2^-12 output scale becomes tap / 8192. A noise-free QPSK symbol then reaches 11,180 codes per rail.
    """
    taps = np.array(MF_TAPS_HALF + MF_TAPS_HALF[-2::-1], dtype=np.float64) / 8192
    out = np.convolve(samples, taps)
    return np.clip(out.real, -1, 32767 / 32768) + 1j * np.clip(out.imag, -1, 32767 / 32768)


# Coarse frequency estimate

def luise_estimate(block, lags, lag_step=SAMPLES_PER_SYMBOL, weights="block", previous=None):
    """Fourth-power Luise estimate of one block, in cycles per symbol (fraction of the symbol rate).

    Lags are m * lag_step samples for m = 1..lags. With previous (the samples just before the block)
    every lag reaches back into it and has a full block of terms, as in the hardware. Without it the
    lags stay inside the block, and weights "block" divides every correlation by the block length,
    "exact" by its own number of terms.
    """
    z = np.asarray(block) ** 4
    n = len(z)
    total = 0j
    if previous is not None:
        history = np.asarray(previous)[-lags * lag_step:] ** 4
        extended = np.concatenate([history, z])
        for m in range(1, lags + 1):
            shift = m * lag_step
            total += np.sum(z * np.conj(extended[len(history) - shift:len(history) - shift + n]))
    else:
        for m in range(1, lags + 1):
            shift = m * lag_step
            r = np.sum(z[shift:] * np.conj(z[:n - shift]))
            total += r / (n if weights == "block" else n - shift)
    nu = np.angle(total) / (np.pi * (lags + 1))
    return nu / (4 * lag_step) * SAMPLES_PER_SYMBOL


def luise_range(lags, lag_step=SAMPLES_PER_SYMBOL):
    """Largest offset, in cycles per symbol, that the estimate can represent."""
    return SAMPLES_PER_SYMBOL / (4 * lag_step * (lags + 1))


def luise_trial(offset, ebn0_db, lags, rng, mod=cvt_model.QPSK, blocks=1, lag_step=SAMPLES_PER_SYMBOL,
                weights="block", timing=None, phase=None):
    """Estimates of consecutive 512-sample blocks of a random stream through the matched filter.

    offset is in cycles per symbol; the stream carries random frames with headers and the
    timing phase and carrier phase are random unless given. weights "spanning" lets the lags reach
    into the previous samples as the hardware does.
    """
    symbols_needed = blocks * LUISE_BLOCK // SAMPLES_PER_SYMBOL + 40
    symbols = []
    while len(symbols) < symbols_needed:
        payload = rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8)
        symbols.extend(cvt_model.frame_symbols(payload, mod))
    symbols = np.array(symbols[:symbols_needed])
    samples, _ = cvt_model.shape_symbols(symbols, mod, 0)
    if timing is None:
        timing = rng.uniform(0, SAMPLES_PER_SYMBOL)
    samples = fractional_resample(samples, np.arange(len(samples)) - timing) if timing else samples
    samples = frequency_offset(samples, offset / SAMPLES_PER_SYMBOL,
                               phase=rng.uniform(0, 2 * np.pi) if phase is None else phase)
    samples = add_awgn(samples, ebn0_db, 0, rng)
    filtered = matched_filter(samples)[80:]
    if weights == "spanning":
        start = lags * lag_step
        return np.array([luise_estimate(filtered[start + b * LUISE_BLOCK:start + (b + 1) * LUISE_BLOCK], lags,
                                        lag_step, previous=filtered[b * LUISE_BLOCK:start + b * LUISE_BLOCK])
                         for b in range(blocks)])
    return np.array([luise_estimate(filtered[b * LUISE_BLOCK:(b + 1) * LUISE_BLOCK], lags, lag_step, weights)
                     for b in range(blocks)])


def _test_stream(offset, ebn0_db, rng, mod, samples_needed, timing=None, phase=None):
    """Matched-filter output of random frames with a carrier offset in cycles per symbol."""
    symbols = []
    while len(symbols) * SAMPLES_PER_SYMBOL < samples_needed + 200:
        payload = rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8)
        symbols.extend(cvt_model.frame_symbols(payload, mod))
    samples, _ = cvt_model.shape_symbols(np.array(symbols), mod, 0)
    if timing is None:
        timing = rng.uniform(0, SAMPLES_PER_SYMBOL)
    samples = fractional_resample(samples, np.arange(len(samples)) - timing)
    samples = frequency_offset(samples, offset / SAMPLES_PER_SYMBOL,
                               phase=rng.uniform(0, 2 * np.pi) if phase is None else phase)
    samples = add_awgn(samples, ebn0_db, 0, rng)
    return matched_filter(samples)[80:80 + samples_needed]


def cfc_loop_trial(offset, ebn0_db, lags, gain, blocks, rng, mod=cvt_model.QPSK):
    """Residual offset (cycles per symbol) after each block of a first-order loop around the estimator.

    The estimate of block b, taken on the derotated samples, moves the NCO by gain times the
    estimate from block b + 1 on.
    """
    stream = _test_stream(offset, ebn0_db, rng, mod, blocks * LUISE_BLOCK)
    nco = 0.0
    phase = 0.0
    residual = []
    for b in range(blocks):
        n = np.arange(LUISE_BLOCK)
        rotation = np.exp(-1j * (phase + 2 * np.pi * nco / SAMPLES_PER_SYMBOL * n))
        phase += 2 * np.pi * nco / SAMPLES_PER_SYMBOL * LUISE_BLOCK
        block = stream[b * LUISE_BLOCK:(b + 1) * LUISE_BLOCK] * rotation
        nco += gain * luise_estimate(block, lags)
        residual.append(offset - nco)
    return np.array(residual)


# Receive loops, floating point, at four samples per symbol (F = 1)

def gain_code(code):
    """Loop gain of a 16-bit gain code: mantissa * 2^-(10 + shift)."""
    return (code & 0x7FF) * 2.0 ** -(10 + (code >> 11))


DEFAULT_GAINS = {"cfc": gain_code(0x0200), "ffc_kp": gain_code(0x2AA6), "ffc_ki": gain_code(0x6A43),
                 "tim_kp": gain_code(0x3C9B), "tim_ki": gain_code(0x73EE), "agc": 0.1}

# Coarse estimator lags and loop gears
LAGS = 10
ACQUISITION_BLOCKS = 3
TRACKING_LIMIT = 0.0025
GEAR_SAMPLES = 4096

# Matched-filter level of a noise-free QPSK symbol per rail, and of BPSK, in full-scale units
MF_LEVEL = {cvt_model.BPSK: 16170 / 32768, cvt_model.QPSK: 11180 / 32768, cvt_model.OQPSK: 11180 / 32768}


def power_of(mod):
    return 2 if mod == cvt_model.BPSK else 4


# Carrier line thresholds on the hardware block sum 2^15 * sum z conj(S), fourth power and square
LINE_THRESHOLD = {4: 6144, 2: 32768}
RETURN_BLOCKS = 6

# Signal presence: the running mean of the magnitude estimate over 2^shift samples, with the thresholds
# at which a signal is found and lost in 16-bit units, both raised by a sixteenth above F = 1
PRESENCE = {cvt_model.BPSK: (7, 8960, 8448), cvt_model.QPSK: (6, 9216, 8704), cvt_model.OQPSK: (6, 9216, 8704)}


class PresenceMeasure:
    """The timing unit's signal presence, one input sample (full-scale units) at a time."""

    def __init__(self, mod, log2f=0):
        shift, self.high, self.low = PRESENCE[mod]
        if log2f:
            self.high, self.low = self.high + self.high // 16, self.low + self.low // 16
        self.length = 2 ** shift
        self.mean = 0.0
        self.present = False

    def update(self, sample):
        a, b = abs(sample.real), abs(sample.imag)
        self.mean += ((max(a, b) + 0.3125 * min(a, b)) * 32768 - self.mean) / self.length
        if self.mean > self.high:
            self.present = True
        elif self.mean < self.low:
            self.present = False
        return self.present


def presence(x, mod, log2f=0):
    """Whether the timing unit finds a signal at each sample of its input x."""
    measure = PresenceMeasure(mod, log2f)
    return np.array([measure.update(value) for value in np.asarray(x, dtype=complex).tolist()], dtype=bool)


class CoarseFrequency:
    """Block Luise estimator with symbol-spaced lags driving the NCO of a frequency-locked loop.

    Only blocks whose sum holds a carrier line (line test) are applied. A number g applies 2 g / (k + 1)
    of the k-th block estimate of the three acquisition blocks, their running mean for the default
    g = 0.5, and g / 4 afterwards, with the estimate limited to +-limit of the symbol rate. A list gives
    the gain of each applied block instead, its last entry holding from then on. Six limited estimates of
    one sign in a row return the loop to acquisition. This is the coarse loop of the earlier loops, and
    CarrierLoops uses its estimator only.
    acquire_starts lists the samples at which the first block of an acquisition took effect, acquired
    those at which the third did, and acquiring_spans the spans in between (acquiring high).
    With freeze the word stays where acquisition left it until the next restart. exact replaces the
    word by a given frequency per input sample, the loop's own bookkeeping running on.
    """

    def __init__(self, mod, lags=LAGS, gain=DEFAULT_GAINS["cfc"], block=LUISE_BLOCK, update_delay=3,
                 limit=TRACKING_LIMIT, line_test=True, exact=None, freeze=False, thresholds=LINE_THRESHOLD):
        self.power = power_of(mod)
        self.thresholds = thresholds
        self.exact = exact
        self.freeze = freeze
        self.lags = lags
        if np.ndim(gain) == 0:
            gain = [2 * gain / (k + 1) for k in range(ACQUISITION_BLOCKS)] + [gain / 4]
        self.gain = list(gain)
        self.limit = limit / SAMPLES_PER_SYMBOL
        self.block = block
        self.update_delay = update_delay
        self.line_test = line_test
        self.history = np.zeros(SAMPLES_PER_SYMBOL * (lags + 1), dtype=complex)
        self.word = 0.0
        self.phase = 0.0
        self.pending = None
        self.words = []
        self.acquire_starts = []
        self.acquired = []
        self.acquiring_from = [0]
        self.rejected = 0

    def estimate(self, z):
        """Estimate (cycles per input sample) of one block of z, lags reaching into the previous block,
        and whether the block sum passes the carrier line test."""
        extended = np.concatenate([self.history, z])
        start = len(self.history)
        total = np.zeros(len(z), dtype=complex)
        for m in range(1, self.lags + 1):
            total += extended[start - SAMPLES_PER_SYMBOL * m:len(extended) - SAMPLES_PER_SYMBOL * m]
        r = np.sum(z * np.conj(total))
        self.history = extended[-len(self.history):]
        line = magnitude_estimate(np.array([r * 2.0 ** 15]))[0] >= self.thresholds[self.power]
        return np.angle(r) / (2 * np.pi) / (2 * self.power * (self.lags + 1)), line or not self.line_test

    def carry(self, z):
        """Lag history after samples z that start no block."""
        self.history = np.concatenate([self.history, z])[-len(self.history):]

    def run(self, x, restarts=()):
        """Derotated samples; at each restart index W, the block count and the lag history are cleared
        and a new block starts, the NCO phase carrying on."""
        out = np.empty(len(x), dtype=complex)
        self.phases = np.empty(len(x))
        restarts = sorted(r for r in restarts if 0 < r < len(x))
        start = 0
        applied = 0
        same_sign = (0, 0)
        while start < len(x):
            end = min(start + self.block, len(x))
            cut = next((r for r in restarts if start < r < end), None)
            stop = end if cut is None else cut
            words = np.full(stop - start, self.word)
            if self.pending is not None:
                words[:self.update_delay] = self.pending
            if self.exact is not None:
                words = self.exact[start:stop]
            phases = self.phase + np.concatenate([[0.0], np.cumsum(words[:-1])])
            self.phase = phases[-1] + words[-1]
            self.phases[start:stop] = phases
            y = x[start:stop] * np.exp(-2j * np.pi * phases)
            out[start:stop] = y
            self.pending = None
            if cut is not None:
                self.word = 0.0
                self.history[:] = 0
                applied = 0
                same_sign = (0, 0)
                if len(self.acquiring_from) == len(self.acquired):
                    self.acquiring_from.append(cut)
            elif stop - start == self.block and not (self.freeze and applied >= ACQUISITION_BLOCKS):
                z = y ** 2 / 2 if self.power == 2 else y ** 4
                estimate, line = self.estimate(z)
                if not line:
                    self.rejected += 1
                else:
                    self.pending = self.word
                    gain = self.gain[min(applied, len(self.gain) - 1)]
                    if applied == 0:
                        self.acquire_starts.append(stop + self.update_delay)
                    if applied >= ACQUISITION_BLOCKS:
                        sign = int(np.sign(estimate)) if abs(estimate) > self.limit else 0
                        same_sign = (sign, same_sign[1] + 1 if sign and sign == same_sign[0] else int(sign != 0))
                        estimate = float(np.clip(estimate, -self.limit, self.limit))
                    self.word = float(np.clip(self.word + gain * estimate, -1 / 16, 1 / 16))
                    self.words.append(self.word)
                    applied += 1
                    if applied == ACQUISITION_BLOCKS:
                        self.acquired.append(stop + self.update_delay)
                    if same_sign[1] >= RETURN_BLOCKS:
                        applied = 0
                        same_sign = (0, 0)
                        self.acquiring_from.append(stop + self.update_delay)
            start = stop
        return out


def _acquiring_spans(coarse):
    """[start, end) of every span with the coarse loop acquiring, the last one open when unfinished."""
    ends = list(coarse.acquired) + [np.inf] * (len(coarse.acquiring_from) - len(coarse.acquired))
    return list(zip(coarse.acquiring_from, ends))


class PhaseLoop:
    """Fourth-power (second-power for BPSK) PLL with a PI filter; the error of sample k acts at k + 2.

    For the first gear_samples input samples after reset or a restart kp is doubled and ki multiplied by
    four. Within a hold span the integrator is held at zero. The BPSK error is a quarter of Im(y^2).
    With transfer_limit an integrator that grows past the limit is moved whole into the coarse word at
    one sample. Both NCOs advance by the same total from then on, so the transfer leaves the phase
    continuous, and in floating point the output is that of a loop without transfers.
    """

    def __init__(self, mod, kp=DEFAULT_GAINS["ffc_kp"], ki=DEFAULT_GAINS["ffc_ki"], gear_samples=GEAR_SAMPLES,
                 transfer_limit=None):
        self.mod = mod
        self.kp = kp
        self.ki = ki
        self.gear_samples = gear_samples
        self.transfer_limit = transfer_limit
        self.transfers = []

    def run(self, x, restarts=(), holds=()):
        restarts = set(restarts)
        held = np.zeros(len(x) + 1, dtype=bool)
        for start, end in holds:
            held[int(start):int(min(end, len(x)))] = True
        gear_start = 0
        theta = np.zeros(len(x) + 2)
        integral = 0.0
        moved = 0.0
        out = np.empty(len(x), dtype=complex)
        self.frequency = np.empty(len(x))
        for k, sample in enumerate(x):
            y = sample * np.exp(-2j * np.pi * theta[k])
            out[k] = y
            if self.mod == cvt_model.BPSK:
                error = (y * y).imag / 4
            else:
                error = -(y ** 4).imag
            if k in restarts:
                gear_start = k
            gear = k - gear_start < self.gear_samples
            # a hold span starts at a restart of the coarse unit, which clears what was moved into its word
            if held[k]:
                integral = 0.0
                moved = 0.0
            v = self.kp * (2 if gear else 1) * error + integral
            if not held[k]:
                integral += self.ki * (4 if gear else 1) * error
            theta[k + 2] = theta[k + 1] + v + moved
            if self.transfer_limit is not None and abs(integral) > self.transfer_limit:
                self.transfers.append((k, integral))
                moved += integral
                integral = 0.0
            self.frequency[k] = integral + moved
        self.theta = theta[:len(x)]
        return out


def farrow(x, b, mu):
    """Cubic Lagrange interpolant between x[b] and x[b + 1]."""
    xm1, x0, x1, x2 = x[b - 1], x[b], x[b + 1], x[b + 2]
    s3 = -xm1 + 3 * x0 - 3 * x1 + x2
    s2 = xm1 - 2 * x0 + x1
    s1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2
    return x0 + mu / 6 * (s1 + mu * (3 * s2 + mu * s3))


class TimingLoop:
    """Zero-crossing detector, PI filter and modulo-1 counter control of a cubic interpolator.

    Emits one symbol per symbol period: (i, q, time of the in-phase interpolant, time of the
    quadrature interpolant), times[b] + mu * spacing, spacing being F converter samples. Where present
    is False the detector's error is taken as zero.
    """

    def __init__(self, mod, kp=DEFAULT_GAINS["tim_kp"], ki=DEFAULT_GAINS["tim_ki"], spacing=1,
                 gear_samples=GEAR_SAMPLES):
        self.mod = mod
        self.kp = kp
        self.ki = ki
        self.spacing = spacing
        self.gear_samples = gear_samples

    def run(self, x, times, restarts=(), present=None, acquiring=None):
        """Symbols of x. With present (a flag per sample of x) the loop also follows the timing unit's
        presence rules and settling measure, and settled lists the flag at every symbol. Settled is set by
        64 symbols in a row below the settling level or 32 in a row below half of it, counted only while a
        signal is present and acquiring is low. A symbol above the level clears both counts and settled, and
        one between the two levels clears the 32-symbol count. A symbol without a signal clears both counts
        and settled, so the rows are of symbols with a signal present. acquiring holds the OQPSK integrator
        at zero and clears both counts and settled, as a restart does."""
        restarts = set(restarts)
        gear_start = 0
        eta = 0.5
        v = 0.0
        integral = 0.0
        strobe_next = True
        interpolants = []
        symbols = []
        self.errors = []
        self.settled = []
        level = SETTLE_LEVEL[self.mod] / 16384
        mean_error = 0.0
        long_count = 0
        short_count = 0
        settled = False
        copies = [0.0, 0.0]
        copy_symbols = INTEGRATOR_COPY_SYMBOLS[self.mod]
        present_symbols = 0
        was_present = False
        for n in range(3, len(x)):
            if n in restarts:
                gear_start = n
                long_count, short_count, settled = 0, 0, False
            if present is not None:
                if was_present and not present[n]:
                    integral = copies[0]
                was_present = bool(present[n])
            acquiring_now = acquiring is not None and bool(acquiring[n])
            if acquiring_now:
                long_count, short_count, settled = 0, 0, False
                if self.mod == cvt_model.OQPSK:
                    integral = 0.0
            w = 0.5 + v
            before = eta
            eta -= w
            if eta >= 0:
                continue
            eta += 1.0
            mu = min(2 * before, 2047 / 2048)
            b = n - 2
            value = farrow(x, b, mu)
            time = times[b] + mu * self.spacing
            interpolants.append((value, time, strobe_next))
            if not strobe_next and len(interpolants) >= 4 and interpolants[-2][2]:
                mid, mid_time, _ = interpolants[-1]
                strobe, strobe_time, _ = interpolants[-2]
                if self.mod == cvt_model.OQPSK:
                    symbols.append((strobe.real, mid.imag, strobe_time, mid_time))
                else:
                    symbols.append((strobe.real, strobe.imag, strobe_time, strobe_time))
                self.settled.append(settled)
            if strobe_next and len(interpolants) >= 4:
                current = value
                half = interpolants[-2][0]
                previous = interpolants[-3][0]
                before_previous_half = interpolants[-4][0]
                error = half.real * (np.sign(current.real) - np.sign(previous.real)) / 2
                if self.mod == cvt_model.QPSK:
                    error += half.imag * (np.sign(current.imag) - np.sign(previous.imag)) / 2
                elif self.mod == cvt_model.OQPSK:
                    error += previous.imag * (np.sign(half.imag) - np.sign(before_previous_half.imag)) / 2
                if present is not None:
                    if not was_present:
                        error = 0.0
                    mean_error += error - mean_error / 32

                    # settling counts
                    if not was_present:
                        long_count, short_count, settled = 0, 0, False
                    elif not acquiring_now:
                        size = abs(mean_error) / 32
                        if size >= level:
                            long_count, short_count, settled = 0, 0, False
                        else:
                            long_count += 1
                            short_count = short_count + 1 if size < level / 2 else 0
                            if long_count >= SETTLE_COUNT or short_count >= SETTLE_SHORT_COUNT:
                                settled = True

                    if was_present:
                        present_symbols += 1
                        if present_symbols % copy_symbols == 0:
                            copies = [copies[1], integral]
                gear = n - gear_start < self.gear_samples
                v = self.kp * (2 if gear else 1) * error + integral
                if not (acquiring_now and self.mod == cvt_model.OQPSK):
                    integral += self.ki * (4 if gear else 1) * error
                self.errors.append(error)
            strobe_next = not strobe_next
        return symbols


# Receive loops of the held coarse word, sample by sample

HELD_GAINS = {"ffc_kp": gain_code(0x32A6), "ffc_ki": gain_code(0x7A43)}
HELD_RETURN_BLOCKS = 8
HELD_LINE_THRESHOLD = {4: 6144, 2: 65536}
HANDOVER_LIMIT = 2.0 ** -13
PHASE_WIDE_SAMPLES = 1024

# Settling level of the timing detector's mean error (Q2.14 codes), and its counts in symbols below the
# level and below half of it
SETTLE_LEVEL = {cvt_model.BPSK: 640, cvt_model.QPSK: 1024, cvt_model.OQPSK: 1024}
SETTLE_COUNT = 64
SETTLE_SHORT_COUNT = 32
INTEGRATOR_COPY_SYMBOLS = {cvt_model.BPSK: 64, cvt_model.QPSK: 32, cvt_model.OQPSK: 32}


class CarrierLoops:
    """The coarse NCO with its block estimator and the phase loop, run together sample by sample, with the
    timing unit's presence measure on the phase loop's output.

    Three applied blocks acquire as their running mean at the default CFC gain, and the word is then
    held. While no block of an acquisition has been applied, a signal that appears starts a new block.
    Later blocks only count estimates limited at +-limit, and eight of one sign in a row return to
    acquisition. Once the word is held, an integrator of the phase loop above HANDOVER_LIMIT is moved
    whole into the word. The phase loop holds its integrator at zero while the coarse loop acquires, runs
    four times as wide for 1,024 samples and twice as wide up to 4,096 after reset and after every end of
    acquisition, and takes its error as zero while no signal is present. A block that ends while no signal
    is present is not applied. exact_frequency replaces the word, exact_phase the derotation of both
    NCOs, and present the measured presence by a given flag per sample (each bookkeeping running on).
    """

    def __init__(self, mod, gains, lags=LAGS, log2f=0, limit=TRACKING_LIMIT, update_delay=3, exact_frequency=None,
                 exact_phase=None, present=None):
        self.mod = mod
        self.power = power_of(mod)
        self.gains = gains
        self.lags = lags
        self.log2f = log2f
        self.limit = limit / SAMPLES_PER_SYMBOL
        self.update_delay = update_delay
        self.exact_frequency = exact_frequency
        self.exact_phase = exact_phase
        self.given_present = present
        self.estimator = CoarseFrequency(mod, lags, thresholds=HELD_LINE_THRESHOLD)

    def run(self, x, restarts=()):
        count = len(x)
        restarts = set(int(r) for r in restarts if 0 < r < count)
        kp, ki, cfc_gain = self.gains["ffc_kp"], self.gains["ffc_ki"], self.gains["cfc"]
        bpsk = self.mod == cvt_model.BPSK
        two_pi = 2 * np.pi
        samples = np.asarray(x).tolist()
        exact_phase = None if self.exact_phase is None else np.asarray(self.exact_phase).tolist()
        exact_frequency = None if self.exact_frequency is None else np.asarray(self.exact_frequency).tolist()

        out = np.empty(count, dtype=complex)
        self.phases = np.empty(count)
        self.present = np.empty(count, dtype=bool)
        self.presence_mean = np.empty(count)
        self.acquiring = np.empty(count, dtype=bool)
        self.frequency = np.empty(count)
        self.words = []
        self.acquire_starts = []
        self.acquired = []
        self.returns = []
        self.transfers = []
        self.rejected = 0
        self.held_blocks = 0

        # coarse unit
        word = 0.0
        pending = None
        coarse_phase = 0.0
        applied = 0
        run_sign, run_length = 0, 0
        block = []
        # phase loop
        theta_next, theta_after = 0.0, 0.0
        integral = 0.0
        gear_start = 0
        # presence
        measure = PresenceMeasure(self.mod, self.log2f)
        present = was_present = False

        for n in range(count):
            if n in restarts:
                word = 0.0
                pending = None
                applied = 0
                run_sign, run_length = 0, 0
                block = []
                self.estimator.history[:] = 0
            if pending is not None and n >= pending[0]:
                word = pending[1]
                pending = None
            acquiring = applied < ACQUISITION_BLOCKS
            if self.given_present is not None:
                present = bool(self.given_present[n])
            self.present[n] = present
            self.acquiring[n] = acquiring

            # derotation by both NCOs
            step = word if exact_frequency is None else exact_frequency[n]
            coarse = samples[n] * complex(math.cos(two_pi * coarse_phase), -math.sin(two_pi * coarse_phase))
            if present and not was_present and applied == 0 and block:
                self.estimator.carry(self._power(np.array(block)))
                block = []
            was_present = present
            block.append(coarse)
            theta = theta_next
            if self.exact_phase is None:
                total_phase = coarse_phase + theta
                y = coarse * complex(math.cos(two_pi * theta), -math.sin(two_pi * theta))
            else:
                total_phase = exact_phase[n]
                y = samples[n] * complex(math.cos(two_pi * total_phase), -math.sin(two_pi * total_phase))
            out[n] = y
            self.phases[n] = total_phase

            # presence measure of the timing unit
            measured = measure.update(y)
            self.presence_mean[n] = measure.mean
            if self.given_present is None:
                present = measured

            # phase loop: coast while no signal, integrator held while the coarse loop acquires
            if not self.present[n]:
                error = 0.0
            elif bpsk:
                error = (y * y).imag / 4
            else:
                y2 = y * y
                error = -(y2 * y2).imag
            if n - gear_start < PHASE_WIDE_SAMPLES:
                p_gain, i_gain = kp * 4, ki * 16
            elif n - gear_start < GEAR_SAMPLES:
                p_gain, i_gain = kp * 2, ki * 4
            else:
                p_gain, i_gain = kp, ki
            if acquiring:
                integral = 0.0
            elif abs(integral) > HANDOVER_LIMIT and self.exact_frequency is None and abs(word + integral) <= 1 / 16:
                self.transfers.append((n, integral))
                if pending is not None:
                    pending = (pending[0], pending[1] + integral)
                word += integral
                integral = 0.0
            v = p_gain * error + integral
            if not acquiring:
                integral += i_gain * error
            theta_next, theta_after = theta_after, theta_after + v
            coarse_phase += step
            self.frequency[n] = word + integral

            # end of a coarse block
            if len(block) == LUISE_BLOCK:
                y1 = np.array(block)
                block = []
                estimate, line = self.estimator.estimate(self._power(y1))
                if not line or not present:
                    self.rejected += 1
                    continue
                if applied < ACQUISITION_BLOCKS:
                    if applied == 0:
                        self.acquire_starts.append(n + 1 + self.update_delay)
                    new_word = float(np.clip(word + 2 * cfc_gain / (applied + 1) * estimate, -1 / 16, 1 / 16))
                    pending = (n + 1 + self.update_delay, new_word)
                    self.words.append(new_word)
                    applied += 1
                    if applied == ACQUISITION_BLOCKS:
                        self.acquired.append(n + 1 + self.update_delay)
                        gear_start = n + 1 + self.update_delay
                    continue
                self.held_blocks += 1
                sign = int(np.sign(estimate)) if abs(estimate) > self.limit else 0
                run_length = run_length + 1 if sign and sign == run_sign else int(sign != 0)
                run_sign = sign
                if run_length >= HELD_RETURN_BLOCKS:
                    applied = 0
                    run_sign, run_length = 0, 0
                    self.returns.append(n + 1 + self.update_delay)
        self.word = word
        return out

    def _power(self, y):
        return y ** 2 / 2 if self.power == 2 else y ** 4


# Link through the channel and the loops

def magnitude_estimate(x):
    a = np.abs(x.real)
    b = np.abs(x.imag)
    return np.maximum(a, b) + 0.3125 * np.minimum(a, b)


def ideal_agc(x, reference=0.5):
    """Static gain that puts the mean magnitude estimate at the reference (the loop's settled state)."""
    return x * (reference / np.mean(magnitude_estimate(x)))


def _mf_gain(mod, rng):
    symbols = np.concatenate([cvt_model.frame_symbols(rng.integers(0, 2, 175, dtype=np.uint8), mod)
                              for _ in range(20)])
    samples, _ = cvt_model.shape_symbols(symbols, mod, 0)
    return MF_LEVEL[mod] * np.mean(magnitude_estimate(samples[100:-100])) / 0.5


def transmit_stream(payloads, mod, idle=(), log2f=0, closing=False, silence=0):
    """Frames back to back on the slot grid; returns samples and each frame's reference sample.

    Frames whose index is in idle are sent as idle frames. With closing the stream ends with one idle
    header after its last frame, and silence appends that many empty slots.
    """
    symbols = [cvt_model.frame_symbols(p, mod, idle=f in idle) for f, p in enumerate(payloads)]
    if closing:
        symbols.append(cvt_model.header_symbols(mod, idle=True))
    symbols.append(np.zeros(silence * cvt_model.frame_length_symbols(mod), dtype=complex))
    symbols = np.concatenate(symbols)
    samples, reference = cvt_model.shape_symbols(symbols, mod, log2f)
    slot = cvt_model.slot_samples(mod, log2f)
    return samples, reference + slot * np.arange(len(payloads))


def exact_timing(x, times, first, period, mod, spacing, residual):
    """Symbols as the timing loop delivers them, interpolated at the true instants first + k period.

    times holds the time of every sample of x in converter samples, spaced by spacing, and residual the
    carrier phase left on it in cycles. Where that phase sits near 90 or 270 degrees, OQPSK symbols
    are taken half a symbol later, as the timing loop does when the quadrature rail carries the
    in-phase symbols.
    """
    base_time = times[0]
    half = period / 2 if mod == cvt_model.OQPSK else 0.0
    low = int(np.ceil((base_time + 2 * spacing - first) / period))
    high = int(np.floor((base_time + (len(x) - 4) * spacing - half - first) / period))
    instants = first + period * np.arange(low, high + 1)
    if mod == cvt_model.OQPSK:
        index = np.round((instants - base_time) / spacing).astype(np.int64)
        odd = np.round(4 * residual[index]).astype(np.int64) % 2 == 1
        instants = np.where(odd, instants + half, instants)
        high_time = base_time + (len(x) - 4) * spacing - half
        instants = instants[instants <= high_time]

    def at(t):
        position = (t - base_time) / spacing
        b = np.floor(position).astype(np.int64)
        return farrow(x, b, position - b)

    i_values = at(instants)
    q_values = at(instants + half)
    return list(zip(i_values.real, q_values.imag, instants, instants + half))


IDEAL_ELEMENTS = ("agc", "coarse", "phase", "timing", "headers", "scale", "presence")
TRANSFER_LIMIT = 2.0 ** -12


def header_correlation(symbols, start, mod, rotation, pairing):
    """Correlation of 13 symbols from start with the header, after a rotation by rotation * 90 degrees.

    With pairing (OQPSK locked at 90 or 270 degrees) symbol t takes the Q rail of the symbol before.
    """
    values = []
    for k in range(13):
        if pairing:
            z = complex(symbols[start + k][0], symbols[start + k - 1][1])
        else:
            z = complex(symbols[start + k][0], symbols[start + k][1])
        values.append(z * 1j ** rotation)
    values = np.array(values)
    rails = values.real + (values.imag if mod != cvt_model.BPSK else 0)
    return float(np.dot(rails, cvt_model.BARKER))


def link(frames, mod, ebn0_db, rng, delay=37.42, ppm=0.0, offset=0.0, ramp=0.0, phase=None, lags=LAGS,
         gains=None, noise=True, decode_k=None, frontend="design", level=0.25, sync="aided", idle=(), log2f=0,
         restart_rule="search", adc_bits=None, step_detector="average", settle_on_step=False, ideal=(),
         carrier="documented", closing=True, loops="held"):
    """Random frames through the channel and the floating-point loops.

    offset is in cycles per symbol and ramp in cycles per symbol squared, delay in converter samples.
    The transmitter interpolates by F = 2^log2f with ideal halfbands and the receiver decimates with
    the design halfband. Returns a dict with the true
    arrival time of each frame's reference point (ADC samples), the measured timestamp of each frame
    whose header was found near its slot (NaN otherwise), the rotation found and the symbol stream.
    With decode_k set, found frames also go through the bit-exact demapper and decoder ("decoded").
    frontend "design" runs the AGC loop and the front end's matched-filter taps on a signal of the
    given level (signal RMS per rail, full scale 1.0), and its signal steps restart the loops'
    acquisition; "ideal" uses a settled AGC and the level table of the front end. adc_bits rounds and
    clips the converter input to that many bits, with frontend "design". step_detector "average" is the
    AGC's documented signal step, "gain" the fall of the block-averaged AGC gain (gain_steps). With
    settle_on_step a signal step also starts frame synchronization's 512-symbol wait, as a loss does.
    sync "aided" looks for each header near its true slot; "search" runs FrameSync, and then the
    result also lists the delivered frames with the transmitted frame each one matches.
    restart_rule "every" restarts the loops on every signal step, "never" on none, and "search" (with
    sync "search") only on steps while the frame synchronizer is out of lock.

    ideal replaces elements by their ideal (names from IDEAL_ELEMENTS): "agc" fixes the AGC gain at its
    mean over the signal, "coarse" sets the coarse word to the true frequency, "phase" derotates by the
    true carrier phase, "timing" interpolates at the true symbol instants, "headers" hands every data
    frame to the decoder at its true header position with the rotation and pairing that correlate best
    with the known header, and "scale" demaps with the amplitude and noise variance of the frame's own
    payload rails, measured with the transmitted bits known. carrier "transfer" freezes the coarse word
    when acquisition ends and lets the phase loop's integrator carry the residual frequency, moving it
    into the coarse word past TRANSFER_LIMIT. With closing the stream ends with a closing idle header.
    Two slots of silence end every stream.

    loops "held" follows the loops as specified: CarrierLoops, the timing unit's presence rules and
    settling measure, and frame synchronization's lock on settled loops after its fixed wait, its
    unlocked restarts and its search threshold for held headers while no signal is present. With it,
    ideal "presence" replaces the presence measure by the truth, a signal present from the first symbol
    sent to the last, and "timing" reports the loops settled whenever the coarse loop has acquired and a
    signal is present. loops "tracking" is the earlier revision, whose coarse word goes on tracking at a
    quarter of the gain behind a phase loop at 1 % of the symbol rate, with no presence measure and a
    fixed wait of 512 symbols before lock. It takes carrier "transfer" and ideal "presence" has no effect
    on it.
    """
    unknown = set(ideal) - set(IDEAL_ELEMENTS)
    if unknown:
        raise ValueError(f"unknown ideal elements {sorted(unknown)}")
    held = loops == "held"
    gains = dict(DEFAULT_GAINS, **(HELD_GAINS if held else {}), **(gains or {}))
    payloads = rng.integers(0, 2, (frames, cvt_model.INFO_BITS), dtype=np.uint8)
    tx, references = transmit_stream(payloads, mod, idle, log2f, closing, 2)
    scale = 1 + ppm * 1e-6
    rx = plant_delay(tx, delay, ppm, length=int(len(tx) / scale + delay) + 64)
    truth = references / scale + delay

    rate = SAMPLES_PER_SYMBOL << log2f
    start_phase = rng.uniform(0, 2 * np.pi) if phase is None else phase
    rx = frequency_offset(rx, offset / rate, ramp / rate ** 2, start_phase)
    if noise:
        rx = add_awgn(rx, ebn0_db, log2f, rng)
    rx, times = decimate(rx, np.arange(len(rx), dtype=np.float64), log2f)
    restarts = []
    if frontend == "design":
        converter = rx * level / np.sqrt(rail_energy(0) / SAMPLES_PER_SYMBOL)
        if adc_bits:
            step = 2.0 ** (1 - adc_bits)
            converter = (np.clip(np.round(converter.real / step) * step, -1, 1 - step)
                         + 1j * np.clip(np.round(converter.imag / step) * step, -1, 1 - step))
        gain_trace = []
        regulated = agc(converter, mu=gains["agc"], gains=gain_trace)
        if "agc" in ideal:
            settled = np.mean(gain_trace[int(truth[0]):])
            regulated = converter * settled
            regulated = (np.clip(regulated.real, -32767 / 16384, 32767 / 16384)
                         + 1j * np.clip(regulated.imag, -32767 / 16384, 32767 / 16384))
        restarts = signal_steps(regulated) if step_detector == "average" else gain_steps(gain_trace)
        filtered = design_matched_filter(regulated)
    else:
        filtered = matched_filter(ideal_agc(rx)) * _mf_gain(mod, rng)
    spacing = 1 << log2f
    times = np.concatenate([times, times[-1] + spacing * np.arange(1, len(filtered) - len(times) + 1)])
    times = times - spacing * (cvt_model.RRC_TAPS - 1) / 2

    # true carrier of every matched-filter output, in cycles and cycles per input sample
    carrier_phase = offset / rate * times + 0.5 * ramp / rate ** 2 * times ** 2 + start_phase / (2 * np.pi)
    carrier_frequency = (offset / rate + ramp / rate ** 2 * times) * spacing

    # transmitter on from the first symbol's peak to the last one's, half a symbol either side
    sent_symbols = frames * cvt_model.frame_length_symbols(mod) + (13 if closing else 0)
    half_symbol = rate / scale / 2
    true_present = (times >= truth[0] - half_symbol) & (times <= truth[0] + (sent_symbols - 1) * rate / scale
                                                        + half_symbol)

    def strobe_index(symbols):
        return np.clip(np.round((np.array([s[2] for s in symbols]) - times[0]) / spacing).astype(np.int64), 0,
                       len(filtered) - 1)

    def held_loops(kept):
        carrier_loops = CarrierLoops(mod, gains, lags, log2f,
                                     exact_frequency=carrier_frequency if "coarse" in ideal else None,
                                     exact_phase=carrier_phase if "phase" in ideal else None,
                                     present=true_present if "presence" in ideal else None)
        derotated = carrier_loops.run(filtered, kept)
        carrier_loops.residual = carrier_phase - carrier_loops.phases
        timing = TimingLoop(mod, gains["tim_kp"], gains["tim_ki"], spacing)
        if "timing" in ideal:
            timing.errors = []
            symbols = exact_timing(derotated, times, truth[0], rate / scale, mod, spacing, carrier_loops.residual)
            index = strobe_index(symbols)
            timing.settled = list(carrier_loops.present[index] & ~carrier_loops.acquiring[index])
        else:
            gears = sorted(set(kept) | set(carrier_loops.acquire_starts))
            symbols = timing.run(derotated, times, gears, present=carrier_loops.present,
                                 acquiring=carrier_loops.acquiring)
        return symbols, carrier_loops, carrier_loops, timing

    def loops(kept):
        if held:
            return held_loops(kept)
        # Restarts reach the coarse unit. The phase loop holds its integrator while the coarse loop
        # acquires and starts its gear when it has acquired, and the timing loop's gear starts at
        # every restart and every first applied block of an acquisition (acquire_start)
        transfer = carrier == "transfer"
        coarse = CoarseFrequency(mod, lags, gains["cfc"], exact=carrier_frequency if "coarse" in ideal else None,
                                 freeze=transfer)
        fine = PhaseLoop(mod, gains["ffc_kp"], gains["ffc_ki"], transfer_limit=TRANSFER_LIMIT if transfer else None)
        timing = TimingLoop(mod, gains["tim_kp"], gains["tim_ki"], spacing)
        derotated = coarse.run(filtered, kept)
        if "phase" in ideal:
            phase = filtered * np.exp(-2j * np.pi * carrier_phase)
            fine.frequency = np.zeros(len(phase))
        else:
            phase = fine.run(derotated, coarse.acquired, _acquiring_spans(coarse))
        # carrier phase left on the symbols, in cycles
        fine.residual = carrier_phase - (carrier_phase if "phase" in ideal else coarse.phases + fine.theta)
        if "timing" in ideal:
            timing.errors = []
            return (exact_timing(phase, times, truth[0], rate / scale, mod, spacing, fine.residual),
                    coarse, fine, timing)
        timing_gears = sorted(set(kept) | set(coarse.acquire_starts))
        return timing.run(phase, times, timing_gears), coarse, fine, timing

    steps = list(restarts) if restart_rule != "never" else []
    symbols, coarse, fine, timing = loops(steps)

    if sync == "search":
        # A loss of lock restarts the loops as a signal step does, and the rule "search" keeps only the
        # steps that fall outside lock. Both depend on the frame synchronizer's result, so the loops are
        # run again with the restarts found until the set no longer changes.
        def sample_of(index):
            return symbols[index][2] + (cvt_model.RRC_TAPS - 1) // 2 * spacing

        def waits_for(kept):
            # symbols from which frame synchronization waits again, when a signal step starts the wait
            if not settle_on_step:
                return ()
            times = np.array([sample_of(n) for n in range(len(symbols))])
            return [int(np.searchsorted(times, r)) for r in kept if r in steps]

        def sync_inputs(kept):
            # presence, settling and wait events of the held loops at every symbol
            if not held:
                return {}
            index = strobe_index(symbols)
            sample_times = np.array([sample_of(n) for n in range(len(symbols))])
            return {"present": coarse.present[index], "settled": timing.settled,
                    "holding": ~coarse.acquiring[index],
                    "acquire_starts": [int(np.searchsorted(sample_times, a)) for a in coarse.acquire_starts],
                    "loop_restarts": [int(np.searchsorted(sample_times, r)) for r in kept]}

        kept = steps
        converged = "headers" in ideal
        options = {"headers": "headers" in ideal, "true_scale": "scale" in ideal, "idle": idle}
        result = _link_search(symbols, mod, payloads, truth, decode_k, coarse, fine, timing, spacing, waits_for(kept),
                              **options, **sync_inputs(kept))
        for _ in range(12 if "headers" not in ideal else 0):
            spans = [(sample_of(a), sample_of(b) if b is not None else np.inf) for a, b in result["lock_spans"]]
            allowed = steps if restart_rule != "search" else [
                r for r in steps if not any(a <= r < b for a, b in spans)]
            requested = result["loss_symbols"] + result["restart_requests"]
            wanted = sorted(set(allowed) | {int(round(sample_of(n))) for n in requested})
            if wanted == kept:
                converged = True
                break
            kept = wanted
            symbols, coarse, fine, timing = loops(kept)
            result = _link_search(symbols, mod, payloads, truth, decode_k, coarse, fine, timing, spacing,
                                  waits_for(kept), **options, **sync_inputs(kept))
        result["restarts"] = kept
        result["steps"] = list(restarts)
        strobes = np.round((np.array([s[2] for s in symbols]) - times[0]) / spacing).astype(np.int64)
        result["carrier_residual"] = fine.residual[np.clip(strobes, 0, len(filtered) - 1)]
        if held:
            result["present"] = coarse.present[np.clip(strobes, 0, len(filtered) - 1)]
            result["true_present"] = true_present[np.clip(strobes, 0, len(filtered) - 1)]
            result["presence_mean"] = coarse.presence_mean
            result["acquire_starts"], result["acquired"] = coarse.acquire_starts, coarse.acquired
            result["returns"], result["transfers"] = coarse.returns, coarse.transfers
            result["settled"] = np.array(timing.settled)
        result["converged"] = converged
        return result

    strobe_times = np.array([s[2] for s in symbols])
    stamps = np.full(frames, np.nan)
    rotations = np.full(frames, -1)
    decoded = np.zeros(frames, dtype=bool)
    demapper = cvt_demap.Demapper()
    for f in range(frames):
        near = int(np.argmin(np.abs(strobe_times - truth[f])))
        best = (0.0, None)
        for start in range(max(near - 2, 1), min(near + 3, len(symbols) - 13)):
            for rotation in range(4):
                for pairing in ((False, True) if mod == cvt_model.OQPSK else (False,)):
                    value = header_correlation(symbols, start, mod, rotation, pairing)
                    if value > best[0]:
                        best = (value, (start, rotation, pairing))
        level = 13 * MF_LEVEL[mod] * (2 if mod != cvt_model.BPSK else 1)
        if best[1] is not None and best[0] > 0.5 * level:
            start, rotation, pairing = best[1]
            stamps[f] = symbols[start - 1][3] if pairing else symbols[start][2]
            rotations[f] = rotation
            count = cvt_model.frame_length_symbols(mod) - 13
            if decode_k is not None and start + 13 + count <= len(symbols):
                rails = []
                for index in range(start + 13, start + 13 + count):
                    if pairing:
                        z = complex(symbols[index][0], symbols[index - 1][1])
                    else:
                        z = complex(symbols[index][0], symbols[index][1])
                    rails.append(z * 1j ** rotation * 32768)
                rails = np.array(rails)
                i_values = np.clip(np.round(rails.real), -32768, 32767).astype(np.int64)
                q_values = np.clip(np.round(rails.imag), -32768, 32767).astype(np.int64)
                llr, demapper = cvt_demap.demap(i_values, None if mod == cvt_model.BPSK else q_values, mod,
                                                demapper)
                bits, _, syn_ok = cvt_decoder.decode(llr, 16, True, decode_k)
                decoded[f] = syn_ok and np.array_equal(bits, payloads[f])
    return {"truth": truth, "stamps": stamps, "rotations": rotations, "symbols": symbols, "decoded": decoded,
            "cfc_words": np.array(coarse.words), "ffc_frequency": fine.frequency, "tim_errors": timing.errors}


def timestamp_statistics(result, skip=4, log2f=0):
    """Bias and RMS error of the timestamps in symbols, frames after the first `skip`."""
    error = (result["stamps"] - result["truth"])[skip:]
    found = error[~np.isnan(error)]
    symbol = SAMPLES_PER_SYMBOL * (1 << log2f)
    if len(found) == 0:
        return {"found": 0, "frames": len(error), "bias": np.nan, "rms": np.nan}
    return {"found": len(found), "frames": len(error), "bias": float(np.mean(found)) / symbol,
            "rms": float(np.sqrt(np.mean(found ** 2))) / symbol, "std": float(np.std(found)) / symbol}


def frames_to_first_good(result):
    """1-based index of the first frame decoded correctly whose previous header was also found, or -1."""
    found = ~np.isnan(result["stamps"])
    for f in range(1, len(found)):
        if found[f - 1] and found[f] and result["decoded"][f]:
            return f + 1
    return -1


# Frame synchronization as in the receive back end (hard-decision correlators)

THRESHOLDS = {"search": (20, 26), "verify": (20, 18), "lock": (14, 18), "lock_own": (14, 14), "shifted": (20, 18)}
MATCH_RATIO = {cvt_model.BPSK: 9 / 16, cvt_model.QPSK: 10 / 16, cvt_model.OQPSK: 10 / 16}
AMPLITUDE_BPSK = 16170
SIGNAL_WINDOW_BPSK = 5500000
SETTLE_SYMBOLS = 512
ACQUIRE_WAIT_SYMBOLS = 192
SEARCH_PLACES = 4
_CODE_ROWS = []


def is_codeword(bits):
    """True when the first 255 of the bits have zero syndrome over the decoder's 80 rows."""
    if not _CODE_ROWS:
        _CODE_ROWS.append(np.array(cvt_code.reduced_h(), dtype=np.int64))
    return not np.any((_CODE_ROWS[0] @ np.asarray(bits[:cvt_code.N], dtype=np.int64)) % 2)


def _rail_correlation(signs, reference):
    """C(n) over the window ending at symbol n (agreements times two minus 13), n >= 12."""
    c = np.zeros(len(signs), dtype=np.int64)
    window = np.correlate(signs, reference, mode="valid")
    c[12:] = window
    return c


class FrameSync:
    """Search, verify and lock on a symbol stream of (i, q, time_i, time_q) from the timing loop.

    Delivered data frames are returned as dicts with the header's last symbol n, the rotation,
    the pairing, the timestamp and the payload rail values in the transmitter's frame.
    """

    def __init__(self, mod):
        self.mod = mod
        self.slot = cvt_model.frame_length_symbols(mod)
        self.column = 1 if mod == cvt_model.BPSK else 0

    def metrics(self, symbols):
        i_signs = np.where(np.array([s[0] for s in symbols]) < 0, -1, 1)
        q_signs = np.where(np.array([s[1] for s in symbols]) < 0, -1, 1)
        result = {}
        for kind, reference in (("data", cvt_model.BARKER), ("idle", cvt_model.IDLE_HEADER)):
            ci = _rail_correlation(i_signs, reference)
            cq = _rail_correlation(q_signs, reference)
            cq_before = np.concatenate([[0], cq[:-1]])
            if self.mod == cvt_model.BPSK:
                metric = 2 * np.abs(ci)
                shifted = np.zeros(len(ci), dtype=bool)
                second = ci
            else:
                both = (np.abs(ci) >= 5) & (np.abs(cq) >= 5)
                aligned = np.where(both, np.abs(ci) + np.abs(cq), 0)
                if self.mod == cvt_model.OQPSK:
                    aligned = np.where(np.sign(ci) == np.sign(cq), aligned, 0)
                    both_shifted = (np.abs(ci) >= 5) & (np.abs(cq_before) >= 5) & (np.sign(ci) != np.sign(cq_before))
                    shifted_metric = np.where(both_shifted, np.abs(ci) + np.abs(cq_before), 0)
                    shifted = shifted_metric > aligned
                    metric = np.maximum(aligned, shifted_metric)
                    second = np.where(shifted, cq_before, cq)
                else:
                    shifted = np.zeros(len(ci), dtype=bool)
                    metric = aligned
                    second = cq
            result[kind] = (metric, ci, second, shifted)
            result[kind + "_q"] = cq
        return result

    def header(self, metrics, n, threshold_name):
        """(kind, rotation, shifted) of a header ending at n by the best metric, or None."""
        threshold = THRESHOLDS[threshold_name][self.column]
        data, idle = metrics["data"][0][n], metrics["idle"][0][n]
        for kind, own, other in (("data", data, idle), ("idle", idle, data)):
            if own >= threshold and own > other:
                return (kind,) + self._rotation(metrics, kind, n)
        return None

    def _rotation(self, metrics, kind, n):
        _, ci, second, shifted = metrics[kind]
        if self.mod == cvt_model.BPSK:
            return (0 if ci[n] > 0 else 2), False
        signs = (int(np.sign(ci[n])), int(np.sign(second[n])))
        return {(1, 1): 0, (-1, 1): 1, (-1, -1): 2, (1, -1): 3}[signs], bool(shifted[n])

    def held(self, metrics, kind, n, rotation, shifted):
        """Metric of a header kind at n under the rotation and pairing of the last header."""
        _, ci, _, _ = metrics[kind]
        if self.mod == cvt_model.BPSK:
            value = 2 * (ci[n] if rotation == 0 else -ci[n])
            return max(int(value), 0)
        cq = metrics[kind + "_q"]
        q_value = cq[n - 1] if shifted else cq[n]
        sign_i, sign_q = {0: (1, 1), 1: (-1, 1), 2: (-1, -1), 3: (1, -1)}[rotation]
        first, second = sign_i * ci[n], sign_q * q_value
        return int(first + second) if first >= 5 and second >= 5 else 0

    def signal_windows(self, symbols):
        """True at every symbol whose 13-symbol EVM window, in the RTL's units on rails rounded to 16 bits,
        is below SIGNAL_WINDOW_BPSK. BPSK only, every symbol False for the other modulations."""
        if self.mod != cvt_model.BPSK:
            return np.zeros(len(symbols), dtype=bool)
        rails = np.round(np.array([(s[0], s[1]) for s in symbols], dtype=float).reshape(-1, 2) * 32768)
        magnitude = np.minimum(np.abs(np.clip(rails, -32768, 32767)), 32767).astype(np.int64)
        error = ((magnitude[:, 0] - AMPLITUDE_BPSK) >> 4) ** 2 + (magnitude[:, 1] >> 4) ** 2
        window = np.convolve(error, np.ones(13, dtype=np.int64))[:len(error)]
        return window < SIGNAL_WINDOW_BPSK

    def held_threshold(self, kind, last_kind, at_nominal, present):
        """Threshold of the held metric in lock. The kind of the last header takes lock_own at the nominal
        position and shifted beside it, the other kind lock and search. With no signal present both kinds
        need the search threshold."""
        if not present:
            return THRESHOLDS["search"][self.column]
        if kind == last_kind:
            return THRESHOLDS["lock_own" if at_nominal else "shifted"][self.column]
        return THRESHOLDS["lock" if at_nominal else "search"][self.column]

    def header_in_lock(self, metrics, n, nominal, rotation, shifted, present=True, last_kind="data"):
        """(kind, rotation, shifted) of a header at n in lock, or None. The held rotation and pairing
        are kept unless the best metric reaches the search threshold and beats the held one."""
        search_threshold = THRESHOLDS["search"][self.column]
        best = {kind: metrics[kind][0][n] for kind in ("data", "idle")}
        for kind, other in (("data", "idle"), ("idle", "data")):
            held = self.held(metrics, kind, n, rotation, shifted)
            held_threshold = self.held_threshold(kind, last_kind, n == nominal, present)
            if held >= held_threshold and held > best[other]:
                return kind, rotation, shifted
            if best[kind] >= search_threshold and best[kind] > held and best[kind] > best[other]:
                return (kind,) + self._rotation(metrics, kind, n)
        return None

    def split(self, symbols, n, rotation, shifted):
        """True when the 13 symbols ending at n, read at the rotation and pairing, agree with a data or an
        idle header up to some symbol k (1 to 12) and with its complement from k on, in at least 24 of
        the 26 rail values (the I rail counted twice for BPSK)."""
        values = np.array([complex(symbols[m][0], symbols[m - 1][1] if shifted else symbols[m][1])
                           for m in range(n - 12, n + 1)]) * 1j ** (-rotation)
        i_signs = np.where(values.real < 0, -1, 1)
        q_signs = i_signs if self.mod == cvt_model.BPSK else np.where(values.imag < 0, -1, 1)
        for reference in (cvt_model.BARKER, cvt_model.IDLE_HEADER):
            for k in range(1, 13):
                expected = reference * np.where(np.arange(13) < k, 1, -1)
                if np.sum(i_signs == expected) + np.sum(q_signs == expected) >= 24:
                    return True
        return False

    def match(self, symbols, n, rotation, shifted):
        """Rails of the 13 symbols ending at n, read at the rotation and pairing, times the signs of the data
        and the idle header: a (kind, 13) array per rail value, the I rail alone for BPSK."""
        values = np.array([complex(symbols[m][0], symbols[m - 1][1] if shifted else symbols[m][1])
                           for m in range(n - 12, n + 1)]) * 1j ** (-rotation)
        rails = values.real if self.mod == cvt_model.BPSK else values.real + values.imag
        return {kind: rails * reference for kind, reference in (("data", cvt_model.BARKER),
                                                                 ("idle", cvt_model.IDLE_HEADER))}

    def passes(self, total, frame):
        """True when a window's correlation reaches MATCH_RATIO of its rail count times the frame's payload
        mean rail magnitude."""
        count = 13 if self.mod == cvt_model.BPSK else 26
        return total >= MATCH_RATIO[self.mod] * count * frame["level"]

    def candidate(self, symbols, n, rotation, shifted, before=None):
        """A search candidate at the header ending at n. Its codeword result is known after the symbol that
        carries code bit 254. A renewed candidate holds a codeword when its earlier payloads did (before)
        or its own payload does, and a new one (before None) is pending until its own result is known."""
        code_symbols = cvt_code.N if self.mod == cvt_model.BPSK else (cvt_code.N + 1) // 2
        codeword = False
        if n + self.slot - 13 < len(symbols):
            rails = self.payload(symbols, n, rotation, shifted)
            hard = rails.real < 0 if self.mod == cvt_model.BPSK else np.column_stack(
                [rails.real < 0, rails.imag < 0]).ravel()
            codeword = is_codeword(hard.astype(np.uint8) ^ cvt_model.whitening_sequence())
        return {"n": n, "done": n + code_symbols, "codeword": codeword, "before": before}

    @staticmethod
    def known_codeword(candidate, n):
        return bool(candidate["before"]) or (n > candidate["done"] and candidate["codeword"])

    @staticmethod
    def pending(candidate, n):
        return candidate["before"] is None and n <= candidate["done"]

    def payload(self, symbols, n, rotation, shifted):
        count = self.slot - 13
        rails = []
        for index in range(n + 1, n + 1 + count):
            q_value = symbols[index - 1][1] if shifted else symbols[index][1]
            z = complex(symbols[index][0], q_value) * 1j ** (-rotation if rotation else 0)
            rails.append(z)
        return np.array(rails)

    def run(self, symbols, decode=None, restarts=(), present=None, settled=None, acquire_starts=(), holding=None):
        """Delivered data frames; decode(frame) -> bool reports the decoder's result of each frame.

        A data frame waits for the next header position in lock that gives a header with signal (a correlation
        of its window at the held rotation and pairing with the header found of at least MATCH_RATIO of the
        rail count times the frame's payload mean rail magnitude), across one position without one. A header
        that turns the rotation by 180 degrees at the same pairing discards it without that test, unless the
        position before held a split header with signal, and then it needs the test with the sign turned. It
        is decoded at any other header with signal. It is
        decoded unconfirmed (its "unconfirmed" set) at the second position without one, or at the first when a
        data header there starts the next frame. A failed or discarded frame in lock adds one to the failure
        count, as does a missing header with a signal present, and a good frame clears it. Four in a row, or
        three missing headers, return to search, and four failures discard the frame just begun. Their header
        position is barred for four slots unless a frame of that lock decoded good. No lock is entered within
        512 symbols of the start or of a loss
        (restarts lists further symbols that start such a wait). Discarded frames are listed in discarded.

        With settled (the timing unit's flag at every symbol) the lock also waits for a settled symbol since
        the start, the last loss or restart (restarts) and the first block of the last acquisition
        (acquire_starts), and the fixed wait ends no earlier than 192 symbols after that block. Three slots
        without lock after the fixed wait, or after the loops settle if that is later, request a restart of
        the loops, listed in restart_requests.

        In search a header outside a barred phase takes one of SEARCH_PLACES places until it is due a slot
        later, when a header there verifies it or renews it. A candidate whose payload (the hard decisions
        of its 255 code bits at its rotation and pairing, whitening removed) is no codeword is not verified
        while another candidate holds one, and a codeword once seen after a candidate's header is kept
        through its renewals until it gives up its place. A hit that finds every place taken is refused and
        marks the pool crowded for two slots, and while it is crowded a due candidate without a codeword
        gives up its place, neither verified nor renewed. Once a hit has been refused since the last lock,
        a candidate without a codeword is also not verified while a new candidate is still pending on its
        first payload.

        With present (a flag at every symbol) a held metric in lock needs the search threshold while no
        signal is present (for BPSK, while its EVM window is also at or above SIGNAL_WINDOW_BPSK), and with
        holding (the coarse word held at every symbol) a signal that appears out of lock after 16 symbols
        without one requests a restart.
        """
        metrics = self.metrics(symbols)
        signal_window = self.signal_windows(symbols)
        state = "search"
        candidates = []
        crowded = 0
        refused = False
        barred = {}
        nominal = None
        missing = 0
        failures = 0
        decoded = False
        rotation, shifted = 0, False
        last_kind = "data"
        settle_from = [0] + sorted(restarts)
        delivered = []
        self.losses = 0
        self.failures = 0
        self.discards = 0
        self.discarded = []
        self.unconfirmed = 0
        self.lock_spans = []
        self.loss_symbols = []
        self.restart_requests = []
        n = 13
        last = len(symbols) - self.slot - 2

        # restarts of the loops and of the fixed wait, those found here included
        own_waits = []
        event_symbols = sorted({0} | {int(r) for r in restarts})
        acquire_symbols = sorted(int(a) for a in acquire_starts)
        if settled is not None:
            settled = np.asarray(settled, dtype=bool)
            settled_count = np.concatenate([[0], np.cumsum(settled)])
            following = np.full(len(settled) + 1, len(settled))
            for index in range(len(settled) - 1, -1, -1):
                following[index] = index if settled[index] else following[index + 1]

        def wait_start(at, recent=True):
            """Symbol from which the loops must settle and the end of the fixed wait, for a symbol; without
            recent the restarts and acquisitions of the last two symbols are left out."""
            before = at if recent else at - 2
            restart = event_symbols[int(np.searchsorted(event_symbols, before, side="right")) - 1]
            restart = max([restart] + [s for s in own_waits if s <= at])
            acquisition = acquire_symbols[:int(np.searchsorted(acquire_symbols, before, side="right"))]
            if acquisition and acquisition[-1] >= restart:
                since = acquisition[-1]
                return since, max(restart + SETTLE_SYMBOLS, since + ACQUIRE_WAIT_SYMBOLS) - 1
            return restart, restart + SETTLE_SYMBOLS - 1

        if holding is not None:
            absent_run = np.zeros(len(symbols) + 1, dtype=np.int64)
            for index in range(len(symbols)):
                absent_run[index + 1] = 0 if present[index] else absent_run[index] + 1

        def lose(at):
            self.losses += 1
            self.lock_spans[-1] = (self.lock_spans[-1][0], at)
            self.loss_symbols.append(at)
            settle_from.append(at)
            own_waits.append(at)

        def close(frame, counted):
            """Decode a waiting frame; returns True when the failure rule returns to search."""
            nonlocal failures, decoded
            delivered.append(frame)
            ok = decode(frame) if decode else True
            self.failures += not ok
            if not counted:
                return False
            failures = 0 if ok else failures + 1
            decoded |= ok
            return failures >= 4

        waiting = None
        waiting_missed = split_seen = False

        def best_split(products):
            prefix = np.cumsum(products)
            return np.max(2 * prefix[:12] - prefix[12])

        def signal(position, kind, turned):
            if waiting is None:
                return False
            total = np.sum(self.match(symbols, position, rotation, shifted)[kind])
            return self.passes(-total if turned else total, waiting)

        def split_signal(position):
            if waiting is None:
                return False
            splits = [best_split(products) for products in self.match(symbols, position, rotation, shifted).values()]
            return self.passes(max(splits), waiting)

        while n <= last:
            if state == "locked":
                found = None
                for position in (nominal - 1, nominal, nominal + 1):
                    signal_here = present is None or bool(present[position]) or bool(signal_window[position])
                    hit = self.header_in_lock(metrics, position, nominal, rotation, shifted, signal_here, last_kind)
                    if hit is not None:
                        found = (position, hit)
                        break
                if found is None:
                    missing += 1
                    if present is None or present[nominal + 1]:
                        failures += 1
                    lost = missing == 3 or failures >= 4
                    if waiting is not None and waiting_missed:
                        frame, waiting = waiting, None
                        frame["unconfirmed"] = True
                        self.unconfirmed += 1
                        lost |= close(frame, True)
                    elif waiting is not None:
                        waiting_missed = True
                        split_seen = self.split(symbols, nominal, rotation, shifted) and split_signal(nominal)
                    if lost:
                        lose(nominal + 1)
                        state, candidates, crowded = "search", [], 0
                        if missing < 3 and not decoded:
                            barred = {nominal % self.slot: 4}
                        n = nominal + 1
                        continue
                    nominal += self.slot
                    n = nominal
                    continue
                missing = 0
                position, (kind, new_rotation, new_shifted) = found
                # The half turn discards without the signal test
                half_turn = new_shifted == shifted and new_rotation == (rotation + 2) % 4
                if half_turn:
                    signal_ok = not split_seen or signal(position, kind, True)
                else:
                    signal_ok = signal(position, kind, False)
                if waiting is not None and not signal_ok:
                    if waiting_missed or kind == "data":
                        frame, waiting = waiting, None
                        frame["unconfirmed"] = True
                        self.unconfirmed += 1
                        close(frame, True)
                    else:
                        waiting_missed, split_seen = True, False
                elif waiting is not None:
                    frame, waiting = waiting, None
                    if half_turn and not split_seen:
                        self.discards += 1
                        self.discarded.append(frame)
                        failures += 1
                    else:
                        close(frame, True)
                if failures >= 4:
                    lose(position + 1)
                    state, candidates, crowded = "search", [], 0
                    if not decoded:
                        barred = {position % self.slot: 4}
                    n = position + 1
                    continue
                rotation, shifted, last_kind = new_rotation, new_shifted, kind
                if kind == "data":
                    waiting = self._frame(symbols, position, rotation, shifted)
                    waiting_missed = split_seen = False
                nominal = position + self.slot
                n = nominal
                continue

            # search and verify, symbol by symbol
            due = next((c for c in candidates if c["n"] + self.slot == n), None)
            candidates = [c for c in candidates if c["n"] + self.slot > n]
            confirming = self.header(metrics, n, "verify") if due is not None else None
            codeword = due is not None and self.known_codeword(due, n)
            released = due is not None and crowded > 0 and not codeword
            blocked = due is not None and not codeword and any(
                self.known_codeword(c, n) or (refused and self.pending(c, n)) for c in candidates)
            verified = confirming is not None and not released and not blocked

            # No lock within 512 symbols of the start or a loss, the verified header waits for the next slot
            if settled is None:
                settling = any(start <= n < start + SETTLE_SYMBOLS - 1 for start in settle_from)
            else:
                since, fixed_end = wait_start(n)
                settling = settled_count[n + 1] == settled_count[since] or n < fixed_end
                # Unlocked restart three slots after the fixed wait, or after the loops settle if that
                # comes later. Loops that never settle still restart from the fixed wait. The count
                # ignores the last two symbols' events, which may be this request fed back to the loops.
                since, fixed_end = wait_start(n, recent=False)
                first = int(following[since])
                counting_from = first if fixed_end < first <= n else fixed_end
                new_signal = (holding is not None and n > 0 and present[n] and absent_run[n] >= 16
                              and holding[n])
                if n >= counting_from + 3 * self.slot or new_signal:
                    self.restart_requests.append(n)
                    own_waits.append(n)
            if verified and not settling:
                kind, rotation, shifted = confirming
                last_kind = kind
                state, missing, failures, decoded, refused = "locked", 0, 0, False, False
                self.lock_spans.append((n, None))
                if kind == "data":
                    waiting = self._frame(symbols, n, rotation, shifted)
                    waiting_missed = split_seen = False
                nominal = n + self.slot
                n = nominal
                continue
            if confirming is not None and not released:
                candidates.append(self.candidate(symbols, n, confirming[1], confirming[2], codeword))
            phase = n % self.slot
            found = self.header(metrics, n, "search") if due is None and barred.get(phase, 0) == 0 else None
            if found is not None and len(candidates) < SEARCH_PLACES:
                candidates.append(self.candidate(symbols, n, found[1], found[2]))
            elif found is not None:
                crowded, refused = 2 * self.slot, True
            if crowded > 0:
                crowded -= 1
            if phase == self.slot - 1:
                barred = {p: s - 1 for p, s in barred.items() if s > 1}
            n += 1
        return delivered

    def _frame(self, symbols, n, rotation, shifted):
        first = n - 12
        stamp = symbols[first - 1][3] if shifted else symbols[first][2]
        rails = self.payload(symbols, n, rotation, shifted)
        values = rails.real if self.mod == cvt_model.BPSK else np.concatenate([rails.real, rails.imag])
        level = np.mean(np.abs(values))
        return {"n": n, "rotation": rotation, "shifted": shifted, "stamp": stamp, "unconfirmed": False,
                "rails": rails, "level": float(level)}


def _true_scale_codes(rails, payload, mod):
    """LLR codes of a frame's payload rail values scaled by 4 A / sigma^2, with the amplitude A and the
    noise variance measured against the transmitted rails, and that scale."""
    sent = cvt_model.payload_symbols(cvt_model.frame_bits(payload), mod)
    if mod == cvt_model.BPSK:
        values, signs = rails.real, sent.real
    else:
        values = np.column_stack([rails.real, rails.imag]).ravel()
        signs = np.column_stack([sent.real, sent.imag]).ravel()
    amplitude = np.mean(values * signs)
    variance = np.mean((values - amplitude * signs) ** 2)
    scale = 4 * amplitude / variance
    codes = np.clip(np.round(values * scale), -cvt_demap.LLR_MAX, cvt_demap.LLR_MAX).astype(np.int64)
    return np.where(cvt_model.whitening_sequence(), -codes, codes), scale


def _genie_frames(symbols, mod, truth, idle):
    """Every data frame at its true header position from 512 symbols on, when frame synchronization
    may lock first. The rotation and pairing, and with them which of the symbols next to the true time
    starts the header, are those that correlate best with the known header."""
    strobe_times = np.array([s[2] for s in symbols])
    sync = FrameSync(mod)
    frames = []
    for f, time in enumerate(truth):
        near = int(np.argmin(np.abs(strobe_times - time)))
        if f in idle or near + 12 < SETTLE_SYMBOLS or near + sync.slot + 1 >= len(symbols):
            continue
        _, first, rotation, pairing = max(
            (header_correlation(symbols, first, mod, rotation, pairing), first, rotation, pairing)
            for first in (near - 1, near, near + 1) for rotation in ((0, 2) if mod == cvt_model.BPSK else range(4))
            for pairing in ((False, True) if mod == cvt_model.OQPSK else (False,)))
        # the payload read of frame synchronization turns the other way
        frames.append(sync._frame(symbols, first + 12, (-rotation) % 4, pairing))
    return frames


def _link_search(symbols, mod, payloads, truth, decode_k, coarse, fine, timing, spacing, waits=(), headers=False,
                 true_scale=False, idle=(), present=None, settled=None, acquire_starts=(), loop_restarts=(),
                 holding=None):
    demapper = cvt_demap.Demapper()
    stamps = np.full(len(truth), np.nan)
    decoded = np.zeros(len(truth), dtype=bool)
    k = 2 if decode_k is None else decode_k
    scale_ratios = []

    def decode(frame):
        nonlocal demapper
        match = int(np.argmin(np.abs(truth - frame["stamp"])))
        frame["frame"] = match if abs(truth[match] - frame["stamp"]) < 2 * SAMPLES_PER_SYMBOL * spacing else -1
        rails = frame["rails"] * 32768
        i_values = np.clip(np.round(rails.real), -32768, 32767).astype(np.int64)
        q_values = np.clip(np.round(rails.imag), -32768, 32767).astype(np.int64)
        mantissa, shift = demapper.scale()
        llr, demapper = cvt_demap.demap(i_values, None if mod == cvt_model.BPSK else q_values, mod, demapper)
        if frame["frame"] >= 0:
            true_llr, scale = _true_scale_codes(i_values + 1j * q_values, payloads[frame["frame"]], mod)
            scale_ratios.append(mantissa * 2.0 ** -shift / scale)
            if true_scale:
                llr = true_llr
        bits, _, syn_ok = cvt_decoder.decode(llr, 16, True, k)
        frame["good"] = bool(syn_ok and frame["frame"] >= 0 and np.array_equal(bits, payloads[frame["frame"]]))
        if frame["frame"] >= 0:
            stamps[frame["frame"]] = frame["stamp"]
            decoded[frame["frame"]] |= frame["good"]
        return bool(syn_ok)

    sync = FrameSync(mod)
    if headers:
        delivered = _genie_frames(symbols, mod, truth, idle)
        for frame in delivered:
            decode(frame)
        sync.losses, sync.failures, sync.discards, sync.unconfirmed = 0, 0, 0, 0
        sync.discarded, sync.lock_spans, sync.loss_symbols, sync.restart_requests = [], [], [], []
    else:
        delivered = sync.run(symbols, decode, sorted(set(waits) | set(loop_restarts)), present, settled,
                             acquire_starts, holding)

    # fate of every transmitted frame: decoded, failed in the decoder, discarded, or never delivered
    outcome = np.full(len(truth), "missed", dtype=object)
    for frame in sync.discarded:
        match = int(np.argmin(np.abs(truth - frame["stamp"])))
        if abs(truth[match] - frame["stamp"]) < 2 * SAMPLES_PER_SYMBOL * spacing:
            outcome[match] = "discarded"
    for frame in delivered:
        if frame["frame"] >= 0:
            outcome[frame["frame"]] = "failed"
    outcome[decoded] = "good"
    return {"truth": truth, "stamps": stamps, "rotations": np.array([f["rotation"] for f in delivered]),
            "losses": sync.losses, "synfail": sync.failures, "lock_spans": sync.lock_spans,
            "loss_symbols": sync.loss_symbols, "restart_requests": sync.restart_requests, "discards": sync.discards,
            "unconfirmed": sync.unconfirmed,
            "outcome": outcome, "scale_ratios": np.array(scale_ratios),
            "symbols": symbols, "decoded": decoded, "delivered": delivered, "cfc_words": np.array(coarse.words),
            "ffc_frequency": fine.frequency, "tim_errors": timing.errors}


def first_good_delivered(result):
    """1-based index of the transmitted frame that was the first delivered and decoded correctly, or -1."""
    for frame in result["delivered"]:
        if frame.get("good"):
            return frame["frame"] + 1
    return -1
