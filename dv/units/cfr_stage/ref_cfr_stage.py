"""Reference of one CFR cancellation stage, from the Crest-factor reduction specification, section Stage."""

from math import isqrt

import numpy as np

TAPS = 255
CENTRE = 127
GENERATORS = 8
ROWS = 32


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(values):
    return np.clip(values, -32768, 32767)


def scale(x_i, x_q, threshold):
    power = x_i * x_i + x_q * x_q
    magnitude = isqrt(power)
    recip = (1 << 31) // magnitude
    a = 32768 - ((threshold * recip) >> 16)
    return rnd(x_i * a, 15), rnd(x_q * a, 15)


def is_peak(power, n, threshold, half):
    if power[n] <= threshold * threshold:
        return False
    for m in range(n - half, n):
        if power[n] <= (power[m] if m >= 0 else 0):
            return False
    for m in range(n + 1, n + half + 1):
        if m < len(power) and power[n] < power[m]:
            return False
    return True


def stage(x_i, x_q, settings, banks):
    """Output rails, missed peaks and allocated peaks for samples 0..N-1 after reset.

    settings[n] is (enable, threshold, win_half, bank) for sample n, and banks[n][b] is the
    content of bank b that a peak at sample n plays, a pair of integer arrays (P_I, P_Q) of
    255 taps. Samples past the end of the input are not
    known, so a peak whose window reaches past the end is not decided here and the caller
    must keep its input long enough.
    """
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    count = len(x_i)
    power = x_i * x_i + x_q * x_q
    cancel_i = np.zeros(count + 2 * TAPS, dtype=np.int64)
    cancel_q = np.zeros(count + 2 * TAPS, dtype=np.int64)
    last_sample = [None] * GENERATORS
    missed = []
    peaks = []
    for n in range(count):
        enable, threshold, half, bank = settings[n]
        if not enable or n + half >= count or not is_peak(power, n, threshold, half):
            continue
        free = [g for g in range(GENERATORS) if last_sample[g] is None or last_sample[g] < n - CENTRE]
        if not free:
            missed.append(n)
            continue
        generator = free[0]
        last_sample[generator] = n + CENTRE
        c_i, c_q = scale(int(x_i[n]), int(x_q[n]), threshold)
        p_i, p_q = banks[n][bank]
        g_i = rnd(c_i * p_i - c_q * p_q, 15)
        g_q = rnd(c_i * p_q + c_q * p_i, 15)
        start = n - CENTRE + TAPS
        cancel_i[start : start + TAPS] += g_i
        cancel_q[start : start + TAPS] += g_q
        peaks.append((n, generator))
    y_i = sat16(x_i - cancel_i[TAPS : TAPS + count])
    y_q = sat16(x_q - cancel_q[TAPS : TAPS + count])
    return y_i, y_q, missed, peaks


def bank_rows(p_i, p_q):
    """The 32 rows of 256 bits of a bank, tap 8j + i of row j in bits [32i+31:32i], {Q, I}."""
    rows = []
    for row in range(ROWS):
        word = 0
        for lane in range(8):
            tap = 8 * row + lane
            if tap < TAPS:
                word |= ((int(p_q[tap]) & 0xFFFF) << 16 | (int(p_i[tap]) & 0xFFFF)) << (32 * lane)
        rows.append(word)
    return rows
