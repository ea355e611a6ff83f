"""Crest-factor reduction of a wide chain: two lanes, generator pairs and split wide pulses."""

from dataclasses import dataclass

import numpy as np

from . import fixed
from .cfr import (
    CENTRE,
    DECIDE_DELAY,
    STAGES,
    TAPS,
    CfrResult,
    StageResult,
    accumulate,
    clip,
    find_peaks,
    played_taps,
    pulse_array,
    row_span,
    scale,
    schedule_peaks,
)

WIDE_TAPS = 2 * TAPS - 1
WIDE_CENTRE = 2 * CENTRE


@dataclass
class WideStageResult(StageResult):
    lanes: np.ndarray = None  # lane of each peak


def wide_banks(pulses):
    """(lead, partner) bank arrays of shape (version, bank, tap, rail).

    pulses is a pair (lead banks, partner banks) as the halves hold them, or a list of such
    pairs when the banks are rewritten during the run.
    """
    if pulses is None:
        zero = np.zeros((1, 2, TAPS, 2), dtype=np.int64)
        return zero, zero.copy()
    if isinstance(pulses, list):
        lead = np.stack([pulse_array(entry[0]) for entry in pulses])
        partner = np.stack([pulse_array(entry[1]) for entry in pulses])
        return lead, partner
    return pulse_array(pulses[0])[None], pulse_array(pulses[1])[None]


def find_wide_peaks(p, threshold, win_half, enabled):
    """Peaks of the wide stream; a win_half of 0 acts as 1, so a clock has at most one."""
    peaks = np.flatnonzero(find_peaks(p, threshold, np.maximum(win_half, 1), enabled))
    if np.any(np.diff(peaks // 2) == 0):
        raise AssertionError("two peaks in one clock")
    return peaks


def run_stage_wide(x_i, x_q, enabled, threshold, win_half, bank, half, lead, partner, version=None):
    """One wide stage on wide samples w = 2m + l, with the settings of each sample's clock."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    count = len(x_i)
    if count % 2:
        raise ValueError("a wide stream holds whole clocks")
    if version is None:
        version = np.zeros(count, dtype=np.int64)
    p = x_i * x_i + x_q * x_q
    peaks = find_wide_peaks(p, threshold, win_half, enabled)
    clock = peaks // 2
    lane = peaks % 2
    length = half[peaks]
    first, last = row_span(length)
    decided = clock + DECIDE_DELAY
    generator = schedule_peaks(decided, decided + first, clock - CENTRE + first, clock - CENTRE + last + lane)
    played = generator >= 0

    pad = 2 * WIDE_TAPS
    acc_i = np.zeros(count + 2 * pad, dtype=np.int64)
    acc_q = np.zeros(count + 2 * pad, dtype=np.int64)
    if played.any():
        w = peaks[played]
        c_i, c_q = scale(x_i[w], x_q[w], threshold[w])
        index = np.arange(TAPS)[None, :]
        lead_taps = played_taps(lead, version[w], bank[w], length[played])
        partner_taps = played_taps(partner, version[w], bank[w], length[played])
        accumulate(acc_i, acc_q, c_i, c_q, lead_taps, w[:, None] - WIDE_CENTRE + 2 * index, pad)
        accumulate(acc_i, acc_q, c_i, c_q, partner_taps, w[:, None] - WIDE_CENTRE + 1 + 2 * index, pad)
    y_i, sat_i = fixed.sat16(x_i - acc_i[pad : pad + count])
    y_q, sat_q = fixed.sat16(x_q - acc_q[pad : pad + count])
    return WideStageResult(y_i, y_q, peaks, generator, sat_i | sat_q, lane)


def run_cfr_wide(s_i, s_q, settings, pulses, version=None):
    """CFR of a wide chain on the wide composite s[w], zero before w = 0.

    settings is a CfrSettings of the wide samples (both lanes of a clock carry the settings
    of that clock). pulses: see wide_banks.
    """
    lead, partner = wide_banks(pulses)
    y_i = np.asarray(s_i, dtype=np.int64)
    y_q = np.asarray(s_q, dtype=np.int64)
    half = settings.half(len(y_i))
    stages = []
    for stage in range(STAGES):
        enabled = settings.stages > stage
        result = run_stage_wide(y_i, y_q, enabled, settings.thresholds[stage], settings.win_half[stage],
                                settings.pulse_bank, half, lead, partner, version)
        stages.append(result)
        y_i, y_q = result.y_i, result.y_q
    y_i, y_q, clipped = clip(y_i, y_q, settings.clip_enable, settings.clip_threshold)
    return CfrResult(y_i, y_q, stages, clipped)


# Wide pulses

def split_wide_pulse(pulse):
    """Lead and partner bank contents of one wide pulse U[0..508] (complex).

    The lead's index i holds U[2i] and the partner's U[2i + 1], with partner index 254 zero.
    """
    pulse = np.asarray(pulse)
    if len(pulse) != WIDE_TAPS:
        raise ValueError(f"a wide pulse has {WIDE_TAPS} taps, got {len(pulse)}")
    lead = pulse[0::2]
    partner = np.concatenate([pulse[1::2], [0]])
    return lead, partner


def design_wide_pulse(carriers, half=CENTRE, beta=6.0, rate=737.28e6):
    """Composite wide cancellation pulse for a carrier layout at the wide rate.

    The sum of band-limited sincs, one per (offset in Hz, bandwidth in Hz, weight), is
    Kaiser windowed over the 4L + 1 taps around the centre and scaled so that U[254] is
    32767 + 0j. Taps outside the window are zero.
    """
    t = np.arange(WIDE_TAPS) - WIDE_CENTRE
    pulse = np.zeros(WIDE_TAPS, dtype=complex)
    for offset, bandwidth, weight in carriers:
        pulse += weight * bandwidth / rate * np.sinc(bandwidth / rate * t) * np.exp(2j * np.pi * offset / rate * t)
    span = 4 * half + 1
    window = np.zeros(WIDE_TAPS)
    window[WIDE_CENTRE - 2 * half : WIDE_CENTRE + 2 * half + 1] = np.kaiser(span, beta)
    pulse *= window
    pulse *= 32767 / pulse[WIDE_CENTRE].real
    i = np.clip(np.round(pulse.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(pulse.imag), -32768, 32767).astype(np.int64)
    q[WIDE_CENTRE] = 0
    return i + 1j * q


def wide_bank_pair(pulse_bank0, pulse_bank1=None):
    """(lead banks, partner banks) for run_cfr_wide from one or two wide pulses."""
    pulse_bank1 = pulse_bank0 if pulse_bank1 is None else pulse_bank1
    lead0, partner0 = split_wide_pulse(pulse_bank0)
    lead1, partner1 = split_wide_pulse(pulse_bank1)
    return np.stack([lead0, lead1]), np.stack([partner0, partner1])
