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


# Wide chain: the lead carries lane 0 and the partner lane 1 of the composite stream

def wide_composite(lane0, lane1):
    """s[2m + l] from the composite samples that half l took in clock m."""
    stream = []
    for pair in zip(lane0, lane1):
        stream.extend(pair)
    return stream


def halfband_wide_clock(s, m, taps):
    """z[4m + i] for i = 0..3 and the hb_sat flags of the lead (v = 4m) and partner (v = 4m + 2)."""
    def at(w):
        return s[w] if w >= 0 else (0, 0)

    out = []
    flags = []
    for w in (2 * m, 2 * m + 1):
        even = []
        flag = False
        for rail in range(2):
            v = sum(taps[2 * t] * at(w - t)[rail] for t in range(10))
            r = rnd(v, 15)
            flag |= r != sat16(r)
            even.append(sat16(r))
        out.append(tuple(even))
        out.append(at(w - 4))
        flags.append(flag)
    return out, flags


def halfband_by_mode(lane0, lane1, wide, taps):
    """Filter outputs per clock of both halves, each clock in its own mode.

    Returns z_lead[m] = (s0, s1), z_partner[m] = (s0, s1) and the hb_sat flags per half.
    A normal clock filters each half's own stream, a wide clock the interleaved one, and
    both read history by clock and half whatever mode it was taken in.
    """
    s = wide_composite(lane0, lane1)
    lead_z, lead_pass = halfband(lane0, taps)
    partner_z, partner_pass = halfband(lane1, taps)
    z_lead, z_partner, sat_lead, sat_partner = [], [], [], []
    for m in range(len(lane0)):
        if wide[m]:
            four, flags = halfband_wide_clock(s, m, taps)
            z_lead.append((four[0], four[1]))
            z_partner.append((four[2], four[3]))
            sat_lead.append(flags[0])
            sat_partner.append(flags[1])
        else:
            z_lead.append((lead_z[2 * m], lead_z[2 * m + 1]))
            z_partner.append((partner_z[2 * m], partner_z[2 * m + 1]))
            sat_lead.append(lead_pass[m])
            sat_partner.append(partner_pass[m])
    return z_lead, z_partner, sat_lead, sat_partner


def predistort_by_mode(z_lead, z_partner, wide, cfgs, luts_of_clock):
    """Outputs per clock of both halves: each clock in its own mode, configuration and LUTs.

    luts_of_clock(m) gives the banks of the lead and of the partner for clock m.
    In a wide clock the actuator runs on z[4m + i] (lead s0, s1, partner s0, s1 of clock m),
    in a normal clock each half on its own pair stream z[2m + lane].
    """
    wide_z = []
    for lead, partner in zip(z_lead, z_partner):
        wide_z.extend(lead + partner)
    lead_z = [s for pair in z_lead for s in pair]
    partner_z = [s for pair in z_partner for s in pair]
    y_lead, y_partner, sat_lead, sat_partner = [], [], [], []
    for m in range(len(z_lead)):
        lead_luts, partner_luts = luts_of_clock(m)
        cfg = cfgs[m]
        if wide[m]:
            halves = ([predistort_sample(wide_z, 4 * m + i, cfg, lead_luts) for i in range(2)],
                      [predistort_sample(wide_z, 4 * m + i, cfg, partner_luts) for i in range(2, 4)])
        else:
            halves = ([predistort_sample(lead_z, 2 * m + i, cfg, lead_luts) for i in range(2)],
                      [predistort_sample(partner_z, 2 * m + i, cfg, partner_luts) for i in range(2)])
        y_lead.append(tuple(y for y, _ in halves[0]))
        y_partner.append(tuple(y for y, _ in halves[1]))
        sat_lead.append(sum(int(f) for _, f in halves[0]))
        sat_partner.append(sum(int(f) for _, f in halves[1]))
    return y_lead, y_partner, sat_lead, sat_partner
