"""Two-carrier case of the closed-loop adaptation tests: one NR slot per carrier, played in a loop."""

from dataclasses import replace

import numpy as np
from py3gpp.nrOFDMModulate import nrOFDMModulate
from py3gpp.nrSymbolModulate import nrSymbolModulate

from mtp_model import CfrConfig, DpdConfig, stimulus
from mtp_model.coef import bits
from cases.cfr_two_carrier import LAYOUT_A, chain_config, pulse_for

SYMBOLS = 14
BACKOFF_DB = 15.0
# Keep each carrier's spectrum within its transmission bandwidth plus this margin, so the
# waveform itself leaks far less than the PA does.
MARGIN_HZ = 0.5e6

LAYOUT = LAYOUT_A
CARRIERS = tuple((c.offset_hz, c.bw_class) for c in LAYOUT)
CFR = CfrConfig(stages=3, thresholds=(12000, 12000, 12000), win_half=(3, 3, 3), clip_enable=True,
                clip_threshold=12150, pulse_bank=1)

# Adaptation settings
ORDERS = (4, 2, 2, 0, 0, 0, 0, 0)
BRANCH_ENABLE = 0b0000_0111
MU = 128
LAG_RANGE = 512
CONF_THRESHOLD = 1024
PIVOT_THRESHOLD = bits(np.float32(2.0**-24))
LAMBDA = bits(np.float32(2.0**-20))
INTERVAL_NEVER = 0xFFFFFF

# Screening: feedback to reference power ratio in Q4.12, with the loop gain near 4
RATIO_LO = 1 << 12
RATIO_HI = 0xFFFF
FLAT_LEN = 64


def slot(seed, bw_class, modulation, symbols=SYMBOLS):
    """One slot of an NR carrier (or several), filtered to its band circularly so that it repeats without a seam."""
    rng = np.random.default_rng(seed)
    subcarriers = 12 * stimulus.CLASS_RB[bw_class]
    width = stimulus.BITS_PER_SYMBOL[modulation]
    grid = np.zeros((subcarriers, symbols), dtype=complex)
    for symbol in range(symbols):
        grid[:, symbol] = nrSymbolModulate(rng.integers(0, 2, size=subcarriers * width), modulation)
    waveform, _ = nrOFDMModulate(grid=grid, scs=stimulus.SCS_KHZ, initialNSlot=0,
                                 SampleRate=int(stimulus.CARRIER_RATE))
    spectrum = np.fft.fft(waveform)
    frequencies = np.fft.fftfreq(len(waveform), 1 / stimulus.CARRIER_RATE)
    spectrum[np.abs(frequencies) > subcarriers * 30e3 / 2 + MARGIN_HZ] = 0
    return stimulus.scale_to_rails(np.fft.ifft(spectrum), BACKOFF_DB)


def carriers(seed):
    return [slot(seed + index, c.bw_class, c.modulation) for index, c in enumerate(LAYOUT)]


def config(lut_bank=0, bypass=False, layout=LAYOUT):
    return replace(chain_config(layout, CFR), dpd=DpdConfig(bypass=bypass, lut_bank=lut_bank, branch_en=BRANCH_ENABLE))


def order_word():
    return sum(order << (3 * branch) for branch, order in enumerate(ORDERS))


def pulse():
    return pulse_for(LAYOUT)
