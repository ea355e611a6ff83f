"""Frequency-domain figures of the filter tables and of recorded DAC output."""

import numpy as np
from scipy import signal

CARRIER_RATE_MHZ = 122.88
COMPOSITE_RATE_MHZ = 368.64
DAC_RATE_MHZ = 737.28


def response_figures(taps, rate_mhz, passband_mhz, stopband_mhz, gain, points=100001):
    """Passband ripple (peak to peak, dB) and image rejection (dB below the nominal gain)."""
    freq, response = signal.freqz(np.asarray(taps, dtype=float), worN=np.linspace(0, rate_mhz / 2, points), fs=rate_mhz)
    magnitude = np.abs(response)
    passband = magnitude[freq <= passband_mhz]
    stopband = magnitude[freq >= stopband_mhz]
    ripple = 20 * np.log10(passband.max() / passband.min())
    rejection = 20 * np.log10(gain / stopband.max())
    return ripple, rejection


def duc_band_edges(passband_mhz):
    """Stopband of the interpolator by three starts where the first image begins."""
    return passband_mhz, CARRIER_RATE_MHZ - passband_mhz


def hb_band_edges(passband_mhz):
    return passband_mhz, COMPOSITE_RATE_MHZ - passband_mhz


def remez_reference(length, rate_mhz, passband_mhz, stopband_mhz, gain, ripple_db, scale=32768):
    """Equiripple design of the same length and band edges, rounded to integer taps.

    The stopband weight is searched so that the passband ripple of the float design is
    closest to ripple_db, so the two designs are compared at equal ripple.
    """
    bands = [0, passband_mhz, stopband_mhz, rate_mhz / 2]
    best = None
    for weight in np.logspace(-1, 5, 61):
        try:
            taps = signal.remez(length, bands, [gain, 0], weight=[1, weight], fs=rate_mhz, maxiter=100)
        except ValueError:
            continue
        ripple, _ = response_figures(taps, rate_mhz, passband_mhz, stopband_mhz, gain, points=20001)
        distance = abs(np.log10(max(ripple, 1e-9)) - np.log10(max(ripple_db, 1e-9)))
        if best is None or distance < best[0]:
            best = (distance, taps)
    return np.round(best[1] * scale).astype(np.int64)


def spectrum(samples, rate_mhz, window="blackmanharris"):
    """Power spectrum in dB, centred, with the frequency axis in MHz."""
    samples = np.asarray(samples, dtype=complex)
    taper = signal.get_window(window, len(samples))
    power = np.abs(np.fft.fftshift(np.fft.fft(samples * taper))) ** 2
    freq = np.fft.fftshift(np.fft.fftfreq(len(samples), 1 / rate_mhz))
    return freq, 10 * np.log10(power + 1e-30)


def band_power(freq, power_db, low_mhz, high_mhz):
    pick = (freq >= low_mhz) & (freq <= high_mhz)
    return 10 * np.log10(np.sum(10 ** (power_db[pick] / 10)) + 1e-30)


def peak_in(freq, power_db, low_mhz, high_mhz):
    pick = (freq >= low_mhz) & (freq <= high_mhz)
    return power_db[pick].max()
