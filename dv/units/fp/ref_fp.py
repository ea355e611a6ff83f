"""NumPy reference of the floating-point units, with the flush-to-zero rules of the engine."""

import numpy as np

QNAN = 0x7FC00000
TINY = 2.0**-126


def bits_to_f64(bits):
    """Float32 bit patterns to float64 values, denormals read as zeros of their sign."""
    bits = np.asarray(bits, dtype=np.uint32)
    value = bits.view(np.float32).astype(np.float64)
    denormal = ((bits >> 23) & 0xFF) == 0
    return np.where(denormal, np.copysign(0.0, value), value)


def round_f32(x):
    """Round float64 values to single as if the exponent had no lower limit, then flush."""
    x = np.asarray(x, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        small = np.abs(x) < 2.0**-100
        scaled = np.where(small, x * 2.0**100, x)
        rounded = scaled.astype(np.float32).astype(np.float64)
        rounded = np.where(small, rounded * 2.0**-100, rounded)
        flushed = np.where(np.abs(rounded) < TINY, np.copysign(0.0, x), rounded)
        out = flushed.astype(np.float32).view(np.uint32)
    return np.where(np.isnan(x), np.uint32(QNAN), out).astype(np.uint32)


def fp_add(a, b, sub):
    fb = bits_to_f64(b)
    fb = np.where(np.asarray(sub, dtype=bool), -fb, fb)
    with np.errstate(invalid="ignore"):
        return round_f32(bits_to_f64(a) + fb)


def fp_mul(a, b):
    with np.errstate(invalid="ignore"):
        return round_f32(bits_to_f64(a) * bits_to_f64(b))


def fp_i2f(value, scale):
    value = np.asarray(value, dtype=np.int64)
    rounded = value.astype(np.float64).astype(np.float32).astype(np.float64)
    return round_f32(rounded * 2.0 ** (-np.asarray(scale, dtype=np.float64)))


def fp_f2i16(a):
    x = bits_to_f64(a)
    with np.errstate(invalid="ignore"):
        out = np.clip(np.rint(np.nan_to_num(x, nan=0.0, posinf=1e9, neginf=-1e9)), -32768, 32767)
    return out.astype(np.int64)


def rsqrt_special(a):
    """Exact result for the special inputs of rsqrt, or None for a positive normal."""
    a = int(a)
    exp, frac, sign = (a >> 23) & 0xFF, a & 0x7FFFFF, a >> 31
    if exp == 0xFF and frac:
        return QNAN
    if exp == 0:
        return 0x7F800000
    if sign:
        return QNAN
    if exp == 0xFF:
        return 0
    return None
