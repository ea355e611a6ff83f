"""Time alignment of one capture, bit-exact."""

from dataclasses import dataclass, field

import numpy as np

from .fixed import rnd, to_signed16

WINDOW = 1024
LANES = 16
MAX_LAGS = 512
START_FIRST = 4
END_MARGIN = 1028
STEP_TOLERANCE = 1
PHASE_MIN = -32
PHASE_MAX = 31
CONF_MAX = 65535
SPARE_MASK = 0xFFFC

CAUSE_NONE = 0
CAUSE_CONFIDENCE = 2
CAUSE_DELAY_STEP = 3


@dataclass
class Capture:
    """Reference u, feedback y (spare bits cleared) and the feedback marks, as int64 rails."""

    u_i: np.ndarray
    u_q: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    marked: np.ndarray

    def __len__(self):
        return len(self.u_i)


@dataclass
class AlignResult:
    cause: int = CAUSE_NONE
    lag: int = 0
    lag_end: int = 0
    phase: int = 0
    conf: int = 0
    conf_end: int = 0
    syu_re: int = 0
    syu_im: int = 0
    suu: int = 0
    syy: int = 0
    count: int = 0
    stream: dict = field(default=None, repr=False)


def unpack_capture(ref_words, fb_words):
    """Capture from the 32-bit sample words {Q, I} of both regions."""
    ref = np.asarray(ref_words, dtype=np.int64)
    fb = np.asarray(fb_words, dtype=np.int64)
    return Capture(
        u_i=to_signed16(ref),
        u_q=to_signed16(ref >> 16),
        y_i=to_signed16(fb & SPARE_MASK),
        y_q=to_signed16((fb >> 16) & SPARE_MASK),
        marked=(fb & 3) != 0,
    )


def unpack_memory_words(words):
    """32-bit sample words from 256-bit memory words, sample 0 first."""
    samples = []
    for word in words:
        word = int(word)
        samples.extend((word >> (32 * k)) & 0xFFFFFFFF for k in range(8))
    return np.array(samples, dtype=np.int64)


def effective_range(lag_range):
    return min(max(int(lag_range), 1), MAX_LAGS)


def lg(value):
    """Base-2 logarithm in Q8.8 with a linear mantissa."""
    value = int(value)
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    if exponent >= 8:
        fraction = (value >> (exponent - 8)) & 0xFF
    else:
        fraction = (value << (8 - exponent)) & 0xFF
    return 256 * exponent + fraction


def lag_power(c_i, c_q):
    """P(C) per entry, as Python ints."""
    c_i = np.asarray(c_i, dtype=np.int64) >> 14
    c_q = np.asarray(c_q, dtype=np.int64) >> 14
    return [int(a) * int(a) + int(b) * int(b) for a, b in zip(c_i.tolist(), c_q.tolist())]


def confidence(powers, lag_range):
    peak = max(powers)
    if peak == 0:
        return 0
    value = lg(peak) + lg(lag_range) - lg(sum(powers))
    return min(max(value, 0), CONF_MAX)


def peak_index(powers):
    """Index of the largest power, the lowest one on a tie."""
    best = 0
    for index, power in enumerate(powers):
        if power > powers[best]:
            best = index
    return best


def conj_products(y_i, y_q, u_i, u_q):
    """y * conj(u), exact."""
    return y_i * u_i + y_q * u_q, y_q * u_i - y_i * u_q


def correlate_window(cap, first, lag_range):
    """C_W(L) for the window of WINDOW indices from first, for L = 0 .. R - 1.

    A term whose feedback index lies past the capture is skipped like a marked one.
    """
    n = np.arange(first, first + WINDOW)
    lags = np.arange(lag_range)
    index = n[:, None] + lags[None, :]
    inside = index < len(cap)
    index = np.minimum(index, len(cap) - 1)
    keep = inside & ~cap.marked[index]
    y_i = np.where(keep, cap.y_i[index], 0)
    y_q = np.where(keep, cap.y_q[index], 0)
    u_i = cap.u_i[n][:, None]
    u_q = cap.u_q[n][:, None]
    re, im = conj_products(y_i, y_q, u_i, u_q)
    return re.sum(axis=0), im.sum(axis=0)


def coarse_search(cap, first, lag_range):
    """(peak lag, confidence, lag powers) of one window."""
    c_i, c_q = correlate_window(cap, first, lag_range)
    powers = lag_power(c_i, c_q)
    return peak_index(powers), confidence(powers, lag_range), powers


def farrow_rail(rail, phase, first, count):
    """ua_p[n] of one rail for n = first .. first + count - 1."""
    rail = np.asarray(rail, dtype=np.int64)
    n = np.arange(first, first + count)
    before, now, after, second = rail[n - 1], rail[n], rail[n + 1], rail[n + 2]
    c0 = now
    c1 = rnd(-10923 * before - 16384 * now + 32768 * after - 5461 * second, 15)
    c2 = rnd(16384 * before - 32768 * now + 16384 * after, 15)
    c3 = rnd(-5461 * before + 16384 * now - 16384 * after + 5461 * second, 15)
    t = -int(phase)
    a2 = c2 + rnd(c3 * t, 6)
    a1 = c1 + rnd(a2 * t, 6)
    a0 = c0 + rnd(a1 * t, 6)
    return np.clip(a0, -32768, 32767)


def farrow(cap, phase, first, count):
    return farrow_rail(cap.u_i, phase, first, count), farrow_rail(cap.u_q, phase, first, count)


def fine_sums(cap, lag, phase):
    """P(F(p)) and E(p) over the terms of the start window."""
    n = np.arange(START_FIRST, START_FIRST + WINDOW)
    keep = ~cap.marked[n + lag]
    ua_i, ua_q = farrow(cap, phase, START_FIRST, WINDOW)
    y_i = np.where(keep, cap.y_i[n + lag], 0)
    y_q = np.where(keep, cap.y_q[n + lag], 0)
    re, im = conj_products(y_i, y_q, ua_i, ua_q)
    energy = int(np.where(keep, ua_i * ua_i + ua_q * ua_q, 0).sum())
    return lag_power([re.sum()], [im.sum()])[0], energy


def fine_power(cap, lag, phase):
    """P(F(p)) over the start window."""
    return fine_sums(cap, lag, phase)[0]


def best_score(scores):
    """Index of the largest P / E, compared by cross multiplication, the lowest one on a tie.

    A zero energy scores 0 and beats nothing, so it is skipped rather than multiplied.
    """
    best = 0
    for index, (power, energy) in enumerate(scores):
        if energy == 0:
            continue
        best_power, best_energy = scores[best]
        if best_energy == 0:
            if power > 0:
                best = index
        elif power * best_energy > best_power * energy:
            best = index
    return best


def fine_search(cap, lag):
    """Chosen phase after the two passes of 16 lanes."""
    first = [PHASE_MIN + 4 * k for k in range(LANES)]
    coarse_phase = first[best_score([fine_sums(cap, lag, p) for p in first])]
    second = [p for p in range(coarse_phase - 8, coarse_phase + 8) if PHASE_MIN <= p <= PHASE_MAX]
    return second[best_score([fine_sums(cap, lag, p) for p in second])]


def final_pass(cap, lag, phase):
    """Sums, count and the aligned stream for the chosen delay."""
    size = len(cap)
    last = size - 4 - lag
    n = np.arange(1, last + 1)
    ua_i, ua_q = farrow(cap, phase, 1, len(n))
    y_i = cap.y_i[n + lag]
    y_q = cap.y_q[n + lag]
    term = (n >= START_FIRST) & ~cap.marked[n + lag]
    re, im = conj_products(y_i, y_q, ua_i, ua_q)
    sums = dict(
        syu_re=int(re[term].sum()),
        syu_im=int(im[term].sum()),
        suu=int((ua_i * ua_i + ua_q * ua_q)[term].sum()),
        syy=int((y_i * y_i + y_q * y_q)[term].sum()),
        count=int(term.sum()),
    )
    stream = dict(u_i=ua_i, u_q=ua_q, y_i=y_i, y_q=y_q, term=term)
    return sums, stream


def align(cap, lag_range, conf_threshold):
    """The alignment result of one capture, with the aligned stream when it passed."""
    size = len(cap)
    lags = effective_range(lag_range)
    result = AlignResult()

    result.lag, result.conf, _ = coarse_search(cap, START_FIRST, lags)
    if result.conf < conf_threshold:
        result.cause = CAUSE_CONFIDENCE
        return result

    result.lag_end, result.conf_end, _ = coarse_search(cap, size - END_MARGIN, lags)
    if result.conf_end < conf_threshold:
        result.cause = CAUSE_CONFIDENCE
        return result
    if abs(result.lag_end - result.lag) > STEP_TOLERANCE:
        result.cause = CAUSE_DELAY_STEP
        return result

    result.phase = fine_search(cap, result.lag)
    sums, result.stream = final_pass(cap, result.lag, result.phase)
    for name, value in sums.items():
        setattr(result, name, value)
    return result


def stream_words(stream):
    """Stream beats as packed mtp_align_stream_t values {last, term, u, y}."""
    count = len(stream["u_i"])
    beats = []
    for k in range(count):
        value = int(stream["y_i"][k]) & 0xFFFF
        value |= (int(stream["y_q"][k]) & 0xFFFF) << 16
        value |= (int(stream["u_i"][k]) & 0xFFFF) << 32
        value |= (int(stream["u_q"][k]) & 0xFFFF) << 48
        value |= int(bool(stream["term"][k])) << 64
        value |= int(k == count - 1) << 65
        beats.append(value)
    return beats


# Test captures


def fractional_delay(signal, delay):
    """Band-limited delay of a complex waveform by any real number of samples."""
    signal = np.asarray(signal, dtype=complex)
    size = 1 << int(np.ceil(np.log2(2 * len(signal))))
    spectrum = np.fft.fft(signal, size)
    frequency = np.fft.fftfreq(size)
    return np.fft.ifft(spectrum * np.exp(-2j * np.pi * frequency * delay))[: len(signal)]


def nr_reference(seed, length, rms=6000.0):
    """An NR carrier of 100 MHz at the capture rate of 737.28 Msps, as a complex waveform."""
    from scipy.signal import resample_poly

    from .stimulus import nr_carrier

    symbols = 1 + length // (6 * 4000)
    carrier = nr_carrier(seed, symbols=symbols, bw_class=3, backoff_db=12.0)
    wave = resample_poly(np.asarray(carrier, dtype=complex), 6, 1)
    wave = wave * (rms / np.sqrt(np.mean(np.abs(wave) ** 2)))
    if len(wave) < length:
        raise ValueError("reference too short")
    return wave[:length]


def quantize16(wave):
    return (np.clip(np.round(wave.real), -32768, 32767).astype(np.int64),
            np.clip(np.round(wave.imag), -32768, 32767).astype(np.int64))


def capture_words(reference, size, delay, gain=1.0, snr_db=None, seed=0, step=None,
                  dropped=(), saturated=(), feedback=None, margin=600):
    """Reference and feedback sample words of one capture.

    The feedback is gain * reference delayed by delay samples, on the 16-bit scale, rounded to
    14 bits. step = (sample, delay) changes the delay from that feedback sample on. feedback,
    when given, replaces the delayed reference (noise-only and flatline captures).
    """
    rng = np.random.default_rng(seed)
    wave = np.asarray(reference, dtype=complex)
    u_i, u_q = quantize16(wave[margin:margin + size])

    if feedback is None:
        feedback = gain * fractional_delay(wave, delay)[margin:margin + size]
        if step is not None:
            first, later = step
            moved = gain * fractional_delay(wave, later)[margin:margin + size]
            feedback = np.concatenate([feedback[:first], moved[first:]])
        if snr_db is not None:
            power = np.mean(np.abs(feedback) ** 2) * 10 ** (-snr_db / 10)
            feedback = feedback + np.sqrt(power / 2) * (rng.standard_normal(size) + 1j * rng.standard_normal(size))
    feedback = np.asarray(feedback, dtype=complex)[:size]
    raw_i = np.clip(np.round(feedback.real / 4), -8192, 8191).astype(np.int64)
    raw_q = np.clip(np.round(feedback.imag / 4), -8192, 8191).astype(np.int64)

    sat = np.zeros(size, dtype=bool)
    sat[list(saturated)] = True
    sat |= (np.abs(raw_i) >= 8191) | (np.abs(raw_q) >= 8191) | (raw_i == -8192) | (raw_q == -8192)
    drop = np.zeros(size, dtype=bool)
    drop[list(dropped)] = True

    rail_i = ((raw_i << 2) & 0xFFFF) | sat.astype(np.int64)
    rail_q = (raw_q << 2) & 0xFFFF
    rail_i = np.where(drop, 0x0002, rail_i)
    rail_q = np.where(drop, 0, rail_q)
    ref_words = ((u_q & 0xFFFF) << 16) | (u_i & 0xFFFF)
    fb_words = (rail_q << 16) | rail_i
    return ref_words.astype(np.int64), fb_words.astype(np.int64)
