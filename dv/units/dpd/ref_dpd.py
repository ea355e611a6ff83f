"""Reference of the half-band filter and the predistorter, from the transmit specification."""

import math
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def halfband_taps():
    """Taps g[0..18] from the constant tables of the specification."""
    text = (ROOT / "doc" / "spec" / "coefficients.rst").read_text()
    block = text.split("Taps g[0..18]::", 1)[1]
    taps = [int(v) for v in re.findall(r"-?\d+", block)[:19]]
    assert len(taps) == 19 and taps[9] == 32768
    return taps


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-32768, min(32767, value))


def halfband(composite, taps):
    """z[2n], z[2n+1] and the hb_sat flag for every composite index n.

    composite[n] is (i, q). Samples before index 0 are taken as zero.
    """
    def s(n):
        return composite[n] if n >= 0 else (0, 0)

    z = []
    sat = []
    for n in range(len(composite)):
        even = []
        flag = False
        for rail in range(2):
            v = sum(taps[2 * t] * s(n - t)[rail] for t in range(10))
            r = rnd(v, 15)
            flag |= r != sat16(r)
            even.append(sat16(r))
        z.append(tuple(even))
        z.append(s(n - 4))
        sat.append(flag)
    return z, sat


def lut_address(sample):
    m = math.isqrt(sample[0] ** 2 + sample[1] ** 2)
    mc = min(m, 32767)
    return mc >> 9, mc & 511


def interpolated_gain(lut, idx, frac):
    idx1 = min(idx + 1, 63)
    return tuple(
        lut[idx][rail] + rnd((lut[idx1][rail] - lut[idx][rail]) * frac, 9)
        for rail in range(2)
    )


def branch_delays(cfg, branch):
    if branch < 4:
        return branch, branch
    return cfg["cross_d"][branch - 4], cfg["cross_e"][branch - 4]


def predistort_sample(z, j, cfg, luts):
    """y[j] and its saturation flag under the configuration of its pair."""
    if cfg["bypass"]:
        return z[j], False

    def zs(k):
        return z[k] if k >= 0 else (0, 0)

    acc = [0, 0]
    for b in range(8):
        if not (cfg["branch_en"] >> b) & 1:
            continue
        d, e = branch_delays(cfg, b)
        x = zs(j - d)
        idx, frac = lut_address(zs(j - e))
        g = interpolated_gain(luts[cfg["lut_bank"]][b], idx, frac)
        acc[0] += rnd(x[0] * g[0] - x[1] * g[1], 10)
        acc[1] += rnd(x[0] * g[1] + x[1] * g[0], 10)
    out = [rnd(a, 4) for a in acc]
    flag = any(v != sat16(v) for v in out)
    return (sat16(out[0]), sat16(out[1])), flag
