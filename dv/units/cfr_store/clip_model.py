"""Reference of the CFR hard clipper and the pulse store row layout."""

import math

SAMPLE_MIN, SAMPLE_MAX = -32768, 32767


def round_shift(value, shift):
    """round(v, s) = (v + 2^(s-1)) >>> s"""
    return (value + (1 << (shift - 1))) >> shift


def clip(i, q, enable, threshold):
    """Clipper output (i, q) and the clip event for one sample."""
    if not enable:
        return i, q, False
    magnitude = math.isqrt(i * i + q * q)
    if magnitude <= threshold:
        return i, q, False
    scale = (threshold * ((1 << 31) // magnitude)) >> 16
    return round_shift(i * scale, 15), round_shift(q * scale, 15), True


def pack_iq(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def unpack_iq(word):
    i = word & 0xFFFF
    q = (word >> 16) & 0xFFFF
    return i - ((i >> 15) << 16), q - ((q >> 15) << 16)


def pulse_row(taps, row):
    """Row j of a bank: taps 8j to 8j + 7 as {Q, I} words, tap 8j + k in bits [32k+31:32k].

    taps is the list of 255 complex taps (i, q); tap 255 is zero."""
    word = 0
    for k in range(8):
        t = 8 * row + k
        i, q = taps[t] if t < len(taps) else (0, 0)
        word |= pack_iq(i, q) << (32 * k)
    return word
