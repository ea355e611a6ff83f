"""PA model of the closed-loop tests, and the ACLR and NMSE figures."""

from dataclasses import dataclass, field

import numpy as np

DAC_RATE = 737.28e6
INPUT_SCALE = 16384.0
FEEDBACK_SCALE = 8192.0
FEEDBACK_MAX = 8191
FEEDBACK_MIN = -8192
ORDERS = (1, 3, 5)
MEMORY = 3

# Rows are memory taps m = 0, 1, 2 and columns the odd orders 1, 3 and 5.
COEFFICIENTS = np.array(
    [
        [1.0 + 0.0j, -0.150 - 0.045j, -0.030 + 0.012j],
        [0.070 - 0.040j, -0.020 + 0.012j, 0.006 - 0.003j],
        [-0.025 + 0.015j, 0.008 - 0.004j, -0.002 + 0.001j],
    ]
)
SATURATION = 1.0
SMOOTHNESS = 2.0

# NR carriers: channel bandwidth and transmission bandwidth of each class at 30 kHz
CHANNEL_HZ = {0: 20e6, 1: 40e6, 2: 60e6, 3: 100e6}
OCCUPIED_HZ = {0: 51 * 360e3, 1: 106 * 360e3, 2: 162 * 360e3, 3: 273 * 360e3}
PSD_SEGMENT = 4096


@dataclass
class PaModel:
    """Memory polynomial with a soft limiter, fed DAC samples block by block.

    The memory of the last two input samples is carried from one block to the next, so a
    stream cut into blocks gives the same output as the stream in one piece.
    """

    coefficients: np.ndarray = field(default_factory=lambda: COEFFICIENTS.copy())
    saturation: float = SATURATION
    smoothness: float = SMOOTHNESS
    history: np.ndarray = field(default_factory=lambda: np.zeros(MEMORY - 1, dtype=complex))

    def reset(self):
        self.history = np.zeros(MEMORY - 1, dtype=complex)

    def run(self, dac):
        """PA output for DAC samples (complex, 16-bit scale), on the normalized scale."""
        x = np.asarray(dac, dtype=complex) / INPUT_SCALE
        extended = np.concatenate([self.history, x])
        self.history = extended[len(extended) - (MEMORY - 1):]
        return apply(extended, self.coefficients, self.saturation, self.smoothness)[MEMORY - 1:]


def apply(x, coefficients=COEFFICIENTS, saturation=SATURATION, smoothness=SMOOTHNESS):
    """Memory polynomial of normalized x (zero before x[0]), then the soft limiter."""
    x = np.asarray(x, dtype=complex)
    v = np.zeros(len(x), dtype=complex)
    for tap in range(MEMORY):
        delayed = np.concatenate([np.zeros(tap, dtype=complex), x[: len(x) - tap]])
        magnitude = np.abs(delayed)
        for column, order in enumerate(ORDERS):
            v += coefficients[tap, column] * delayed * magnitude ** (order - 1)
    ratio = (np.abs(v) / saturation) ** (2 * smoothness)
    return v / (1 + ratio) ** (1 / (2 * smoothness))


def to_feedback(y, noise=None):
    """14-bit feedback codes (I, Q) from the PA output, with optional noise in codes."""
    scaled = np.asarray(y, dtype=complex) * FEEDBACK_SCALE
    if noise is not None:
        scaled = scaled + noise
    i = np.clip(np.round(scaled.real), FEEDBACK_MIN, FEEDBACK_MAX).astype(np.int64)
    q = np.clip(np.round(scaled.imag), FEEDBACK_MIN, FEEDBACK_MAX).astype(np.int64)
    return i, q


def noise_for_snr(rng, count, signal_power, snr_db):
    """Complex Gaussian noise in feedback codes at the given SNR against signal_power (codes^2)."""
    power = signal_power * 10 ** (-snr_db / 10)
    return np.sqrt(power / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


# Figures

def psd(samples, rate=DAC_RATE, segment=PSD_SEGMENT):
    """Welch power spectral density with a Hann window and half overlap, zero frequency centred."""
    samples = np.asarray(samples, dtype=complex)
    if len(samples) < segment:
        raise ValueError(f"the ACLR needs at least {segment} samples")
    window = np.hanning(segment)
    step = segment // 2
    starts = range(0, len(samples) - segment + 1, step)
    power = np.zeros(segment)
    for start in starts:
        power += np.abs(np.fft.fft(samples[start : start + segment] * window)) ** 2
    frequencies = np.fft.fftshift(np.fft.fftfreq(segment, 1 / rate))
    return frequencies, np.fft.fftshift(power) / len(starts)


def band_power(frequencies, density, centre, width):
    pick = np.abs(frequencies - centre) <= width / 2
    return float(density[pick].sum())


def aclr_db(samples, carriers, rate=DAC_RATE):
    """ACLR of a carrier layout in dBc, the lower of the two outer sides.

    carriers holds (offset in Hz, class) per carrier. The lowest carrier is compared with
    the band of its own transmission bandwidth one channel bandwidth below it, and the
    highest with the same band above it.
    """
    frequencies, density = psd(samples, rate)
    ordered = sorted(carriers)
    low_offset, low_class = ordered[0]
    high_offset, high_class = ordered[-1]
    sides = []
    for offset, bw_class, sign in ((low_offset, low_class, -1), (high_offset, high_class, 1)):
        width = OCCUPIED_HZ[bw_class]
        channel = band_power(frequencies, density, offset, width)
        adjacent = band_power(frequencies, density, offset + sign * CHANNEL_HZ[bw_class], width)
        sides.append(10 * np.log10(channel / adjacent))
    return min(sides), sides


def nmse_db(reference, output):
    """NMSE of output against the reference after the best complex gain, in dB."""
    reference = np.asarray(reference, dtype=complex)
    output = np.asarray(output, dtype=complex)
    gain = np.vdot(reference, output) / np.vdot(reference, reference)
    error = output / gain - reference
    return 10 * np.log10(np.vdot(error, error).real / np.vdot(reference, reference).real)


def nmse_delay_db(reference, output, span=2.0, step=1 / 64):
    """NMSE after the best complex gain and the best delay of the reference within +-span samples.

    The adaptation aligns each capture to a 1/64 sample, so an update may move the timing of
    the linearized output. Searching the delay keeps that out of the linearity figure.
    """
    reference = np.asarray(reference, dtype=complex)
    size = len(reference)
    spectrum = np.fft.fft(reference)
    turn = -2j * np.pi * np.fft.fftfreq(size)
    edge = 256
    kept = np.asarray(np.asarray(output)[edge : size - edge], dtype=complex)
    best = np.inf
    for delay in np.arange(-span, span + step / 2, step):
        moved = np.fft.ifft(spectrum * np.exp(turn * delay))[edge : size - edge]

        # Same steps as nmse_db, with the reference energy taken once
        energy = np.vdot(moved, moved)
        gain = np.vdot(moved, kept) / energy
        error = kept / gain - moved
        best = min(best, 10 * np.log10(np.vdot(error, error).real / energy.real))
    return best
