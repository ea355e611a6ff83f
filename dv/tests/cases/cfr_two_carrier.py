"""Two-carrier CFR case: NR carriers with their grids, the cancellation pulse, and the figures."""

from dataclasses import dataclass

import numpy as np
from py3gpp.nrOFDMModulate import nrOFDMModulate
from py3gpp.nrSymbolModulate import nrSymbolModulate
from scipy import signal

from mtp_model import CarrierConfig, CfrConfig, ChainConfig, cfr, stimulus

FFT_SIZE = 4096
CCDF_PROBABILITY = 1e-4
PAR_LIMIT_DB = 7.0
EVM_LIMIT_PERCENT = 3.0
OCCUPIED_HZ = {cls: 12 * rb * 30e3 for cls, rb in stimulus.CLASS_RB.items()}


@dataclass(frozen=True)
class Carrier:
    bw_class: int
    offset_hz: float
    gain: int
    modulation: str


@dataclass
class NrCarrier:
    """One carrier's 16-bit samples, its resource grid and the OFDM symbol starts."""

    samples: np.ndarray
    grid: np.ndarray
    cp_lengths: np.ndarray


# Layout A: a 100 MHz and a 40 MHz carrier. Layout B: a 60 MHz and a 20 MHz carrier.
LAYOUT_A = (Carrier(3, -45e6, 11000, "256qam"), Carrier(1, 60e6, 11000, "64qam"))
LAYOUT_B = (Carrier(2, -30e6, 12000, "64qam"), Carrier(0, 70e6, 12000, "256qam"))
BACKOFF_DB = 15.0

# Settings of layout A, in composite LSBs, against a composite RMS of about 5,500. The
# stages take the rare high peaks and the clipper the rest. With the stages lower the
# in-band noise of the pulses costs more EVM than the clipper does for the same PAR, because
# part of the clipper's noise falls outside the carriers.
STAGE_THRESHOLDS = (15000, 15000, 15000)
WIN_HALF = (3, 3, 3)
CLIP_THRESHOLD = 12150

# Stress settings for the bit-exact run, low enough that peaks crowd the generators.
STRESS_THRESHOLDS = (10500, 9800, 9200)
STRESS_WIN_HALF = (1, 3, 7)
STRESS_CLIP = 9500


def nr_carrier(seed, bw_class, modulation, symbols, backoff_db=BACKOFF_DB):
    """As stimulus.nr_carrier, but keeping the grid and the cyclic prefix lengths."""
    rng = np.random.default_rng(seed)
    subcarriers = 12 * stimulus.CLASS_RB[bw_class]
    bits = stimulus.BITS_PER_SYMBOL[modulation]
    grid = np.zeros((subcarriers, symbols), dtype=complex)
    for symbol in range(symbols):
        grid[:, symbol] = nrSymbolModulate(rng.integers(0, 2, size=subcarriers * bits), modulation)
    waveform, info = nrOFDMModulate(grid=grid, scs=stimulus.SCS_KHZ, initialNSlot=0,
                                    SampleRate=int(stimulus.CARRIER_RATE))
    return NrCarrier(stimulus.scale_to_rails(waveform, backoff_db), grid, np.asarray(info["CyclicPrefixLengths"]))


def chain_config(layout, cfr_config):
    carriers = tuple(CarrierConfig(True, c.bw_class, stimulus.fcw_for(c.offset_hz), c.gain) for c in layout)
    return ChainConfig(enable=True, carriers=carriers, cfr=cfr_config)


def cfr_config(pulse_bank, stages=3, clip=True, stress=False):
    if stress:
        return CfrConfig(stages=stages, thresholds=STRESS_THRESHOLDS, win_half=STRESS_WIN_HALF, clip_enable=clip,
                         clip_threshold=STRESS_CLIP, pulse_bank=pulse_bank)
    return CfrConfig(stages=stages, thresholds=STAGE_THRESHOLDS, win_half=WIN_HALF, clip_enable=clip,
                     clip_threshold=CLIP_THRESHOLD, pulse_bank=pulse_bank)


def pulse_for(layout):
    """Composite pulse of a layout, each carrier weighted by the root of its spectral density.

    The cancellation noise then falls on each carrier in proportion to its power, so the
    carriers see about the same EVM.
    """
    bands = []
    for carrier in layout:
        bandwidth = OCCUPIED_HZ[carrier.bw_class]
        bands.append((carrier.offset_hz, bandwidth, carrier.gain / np.sqrt(bandwidth)))
    return cfr.design_pulse(bands)


# Figures

def par_db(samples, probability=CCDF_PROBABILITY):
    """Peak-to-average power ratio exceeded by the given fraction of samples."""
    power = np.abs(np.asarray(samples, dtype=complex)) ** 2
    return 10 * np.log10(np.quantile(power, 1 - probability) / power.mean())


def downconvert(composite, fcw, first_sample):
    """Carrier at 122.88 Msps from the composite stream, undoing the NCO from first_sample."""
    n = np.arange(len(composite))
    phase = ((n - first_sample) * fcw) % (1 << 32)
    mixed = np.asarray(composite, dtype=complex) * np.exp(-2j * np.pi * phase / 2**32)
    taps = signal.firwin(301, 61.44e6 * 0.85, fs=cfr.COMPOSITE_RATE)
    filtered = np.convolve(mixed, taps)[150 : 150 + len(mixed)]
    return filtered[first_sample::3]


def demodulate(carrier_samples, grid, cp_lengths, delay=0):
    """Resource elements of each symbol; delay is in carrier samples."""
    subcarriers, symbols = grid.shape
    low = FFT_SIZE // 2 - subcarriers // 2
    out = np.zeros_like(grid)
    start = delay
    for symbol in range(symbols):
        start += cp_lengths[symbol]
        block = carrier_samples[start : start + FFT_SIZE]
        if len(block) < FFT_SIZE:
            raise ValueError("the recording ends inside an OFDM symbol")
        spectrum = np.fft.fftshift(np.fft.fft(block))
        out[:, symbol] = spectrum[low : low + subcarriers]
        start += FFT_SIZE
    return out


def channel(received_clean, grid):
    """Per-subcarrier response of the clean transmit path, averaged over the symbols."""
    return np.mean(received_clean / grid, axis=1)


def evm_percent(received, grid, response):
    """RMS EVM in percent after equalizing with the clean path's response."""
    equalized = received / response[:, None]
    return 100 * np.sqrt(np.sum(np.abs(equalized - grid) ** 2) / np.sum(np.abs(grid) ** 2))


def carrier_evm(composite, clean, carrier, nr, first_sample, delay):
    """EVM of one carrier from the CFR output, equalized with the path without CFR."""
    fcw = stimulus.fcw_for(carrier.offset_hz)
    measured = demodulate(downconvert(composite, fcw, first_sample), nr.grid, nr.cp_lengths, delay)
    reference = demodulate(downconvert(clean, fcw, first_sample), nr.grid, nr.cp_lengths, delay)
    return evm_percent(measured, nr.grid, channel(reference, nr.grid)), evm_percent(reference, nr.grid,
                                                                                   channel(reference, nr.grid))
