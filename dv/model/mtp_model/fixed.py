"""Fixed-point operators of the transmit specification, on int64 arrays."""

import numpy as np

RAIL_MIN = -32768
RAIL_MAX = 32767


def rnd(value, shift):
    """Round half up: (v + 2^(s-1)) >>> s."""
    value = np.asarray(value, dtype=np.int64)
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    """Clamp to the 16-bit rail range and flag the clamped entries."""
    value = np.asarray(value, dtype=np.int64)
    clipped = np.clip(value, RAIL_MIN, RAIL_MAX)
    return clipped, clipped != value


def isqrt(value):
    """floor(sqrt(v)) for 0 <= v < 2^53, exact."""
    value = np.asarray(value, dtype=np.int64)
    root = np.floor(np.sqrt(value.astype(np.float64))).astype(np.int64)
    root -= (root * root > value).astype(np.int64)
    root += ((root + 1) * (root + 1) <= value).astype(np.int64)
    return root


def magnitude(i, q):
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    return isqrt(i * i + q * q)


def to_signed16(raw):
    raw = np.asarray(raw, dtype=np.int64) & 0xFFFF
    return raw - ((raw & 0x8000) << 1)


def pack_iq(i, q):
    """{Q, I} as an unsigned 32-bit word."""
    return ((np.asarray(q, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(i, dtype=np.int64) & 0xFFFF)


def unpack_iq(word):
    word = np.asarray(word, dtype=np.int64)
    return to_signed16(word), to_signed16(word >> 16)


def pack_pair(i0, q0, i1, q1):
    """{Q1, I1, Q0, I0} as a Python int per entry (64 bits)."""
    low = pack_iq(i0, q0).astype(object)
    high = pack_iq(i1, q1).astype(object)
    return (high << 32) | low


def unpack_pair(words):
    """DAC words {Q1, I1, Q0, I0} to (i0, q0, i1, q1) int64 arrays."""
    words = [int(w) for w in np.atleast_1d(words)]
    low = np.array([w & 0xFFFFFFFF for w in words], dtype=np.int64)
    high = np.array([(w >> 32) & 0xFFFFFFFF for w in words], dtype=np.int64)
    i0, q0 = unpack_iq(low)
    i1, q1 = unpack_iq(high)
    return i0, q0, i1, q1
