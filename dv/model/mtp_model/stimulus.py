"""NR OFDM carriers for the transmit tests, at 122.88 Msps and 16 bits."""

import numpy as np

from py3gpp.nrOFDMModulate import nrOFDMModulate
from py3gpp.nrSymbolModulate import nrSymbolModulate

CARRIER_RATE = 122.88e6
SCS_KHZ = 30
FULL_SCALE = 32767

# Resource blocks of each bandwidth class at 30 kHz
CLASS_RB = {0: 51, 1: 106, 2: 162, 3: 273}
BITS_PER_SYMBOL = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}


def nr_carrier(seed, symbols=1, bw_class=3, modulation="qpsk", backoff_db=12.0):
    """One NR carrier of the class's bandwidth, as complex int64 samples.

    Random data on every subcarrier of every resource block, modulated with
    py3gpp at 4096 points and 122.88 Msps. The RMS level is backoff_db below
    16-bit full scale, and peaks are clamped to the rail range.
    """
    rng = np.random.default_rng(seed)
    subcarriers = 12 * CLASS_RB[bw_class]
    bits = BITS_PER_SYMBOL[modulation]
    grid = np.zeros((subcarriers, symbols), dtype=complex)
    for symbol in range(symbols):
        data = rng.integers(0, 2, size=subcarriers * bits)
        grid[:, symbol] = nrSymbolModulate(data, modulation)
    waveform, _ = nrOFDMModulate(grid=grid, scs=SCS_KHZ, initialNSlot=0, SampleRate=int(CARRIER_RATE))
    return scale_to_rails(waveform, backoff_db)


def scale_to_rails(waveform, backoff_db):
    waveform = np.asarray(waveform, dtype=complex)
    rms = np.sqrt(np.mean(np.abs(waveform) ** 2))
    scaled = waveform * (FULL_SCALE * 10 ** (-backoff_db / 20) / rms)
    i = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return i + 1j * q


def random_samples(seed, count, amplitude=8000):
    rng = np.random.default_rng(seed)
    i = rng.integers(-amplitude, amplitude + 1, size=count)
    q = rng.integers(-amplitude, amplitude + 1, size=count)
    return i + 1j * q


def tone(count, cycles_per_sample, amplitude=8000):
    n = np.arange(count)
    wave = amplitude * np.exp(2j * np.pi * cycles_per_sample * n)
    return np.round(wave.real) + 1j * np.round(wave.imag)


def fcw_for(offset_hz, rate_hz=368.64e6):
    """NCO word for an offset frequency, as the unsigned 32-bit register value."""
    return int(round(offset_hz / rate_hz * 2**32)) & 0xFFFFFFFF
