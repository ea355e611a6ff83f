"""Bit-exact transaction-level model of one transmit chain."""

from dataclasses import dataclass

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import fixed, tables

LATENCY = 688
DUC_PHASE_TAPS = 18
HB_EVEN_TAPS = 10
HB_DELAY = 4
PHASE_BITS = 32
PHASE_MASK = (1 << PHASE_BITS) - 1


def _history(x, depth):
    """Rows [x[k], x[k-1], ..., x[k-depth+1]] with zeros before index 0."""
    padded = np.concatenate([np.zeros(depth - 1, dtype=np.int64), np.asarray(x, dtype=np.int64)])
    return sliding_window_view(padded, depth)[:, ::-1]


def _delayed(x, delay):
    """x[n - delay] with zeros before index 0, for a delay per entry."""
    index = np.arange(len(x)) - np.asarray(delay, dtype=np.int64)
    out = np.where(index >= 0, x[np.maximum(index, 0)], 0)
    return out.astype(np.int64)


# DUC

def interpolate_rail(x, classes, taps=None, ratio=3):
    """u[n] for composite n = ratio * k + p, with the filter class applying to each n.

    taps defaults to the interpolation tables by three; the wide DUC passes its own tables
    with ratio 6.
    """
    if taps is None:
        taps = tables.load()["duc"]
    history = _history(x, taps.shape[1] // ratio)
    count = ratio * len(x)
    out = np.zeros(count, dtype=np.int64)
    for cls in np.unique(classes):
        wanted = classes == cls
        for phase in range(ratio):
            sums = ((history * taps[cls][phase::ratio]) >> 2).sum(axis=1)
            rows = np.arange(phase, count, ratio)
            pick = wanted[rows]
            out[rows[pick]] = sums[pick]
    out, _ = fixed.sat16(fixed.rnd(out, 13))
    return out


def nco_phase(fcw, reset):
    """phi[n] with phi[0] = 0, phi[n] = 0 where reset[n], else phi[n-1] + fcw[n]."""
    fcw = np.asarray(fcw, dtype=np.int64) & PHASE_MASK
    reset = np.asarray(reset, dtype=bool).copy()
    reset[0] = True
    # Each run starts at a reset, so phi is (n - start) * fcw when fcw is constant in the
    # run; otherwise the increments are summed modulo 2^32.
    increments = np.where(reset, 0, fcw)
    run = np.cumsum(reset) - 1
    starts = np.flatnonzero(reset)
    cumulative = np.cumsum(increments)
    base = cumulative[starts][run] - increments[starts][run]
    return (cumulative - base) & PHASE_MASK


def nco_cos_sin(phi):
    table = tables.load()
    phi = np.asarray(phi, dtype=np.int64)
    truncated = phi >> 14
    quadrant = (truncated >> 16) & 3
    address = (truncated >> 8) & 255
    fraction = truncated & 255
    s1 = np.minimum(32767, table["sin"][address] + fixed.rnd(fraction * table["kc"][address], 15))
    c1 = table["cos"][address] - fixed.rnd(fraction * table["ks"][address], 15)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c1, -s1, -c1], s1)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s1, c1, -s1], -c1)
    return cos, sin


def mix(u_i, u_q, cos, sin):
    w_i, _ = fixed.sat16(fixed.rnd(u_i * cos - u_q * sin, 15))
    w_q, _ = fixed.sat16(fixed.rnd(u_i * sin + u_q * cos, 15))
    return w_i, w_q


def apply_gain(i, q, gain, shift=14):
    g_i, sat_i = fixed.sat16(fixed.rnd(i * gain, shift))
    g_q, sat_q = fixed.sat16(fixed.rnd(q * gain, shift))
    return g_i, g_q, sat_i | sat_q


# Half-band

def halfband(s_i, s_q):
    """Pair stream z[2n], z[2n+1] from composite s[n]; returns (z_i, z_q, hb_sat per n)."""
    even_taps = tables.load()["hb"][0::2]
    out = []
    saturated = np.zeros(len(s_i), dtype=bool)
    for rail in (s_i, s_q):
        acc = (_history(rail, HB_EVEN_TAPS) * even_taps).sum(axis=1)
        even, sat = fixed.sat16(fixed.rnd(acc, 15))
        saturated |= sat
        odd = _delayed(rail, np.full(len(rail), HB_DELAY))
        z = np.empty(2 * len(rail), dtype=np.int64)
        z[0::2] = even
        z[1::2] = odd
        out.append(z)
    return out[0], out[1], saturated


# Predistorter

def lut_gain(lut, bank, branch, magnitude):
    """Interpolated gain (I, Q) for each sample from its LUT bank and magnitude."""
    clipped = np.minimum(magnitude, 32767)
    index = clipped >> 9
    fraction = clipped & 511

    # Entry and slope rows of this branch, the slope of the last entry being zero
    table = np.asarray(lut[:, branch, :64], dtype=np.int64)
    slope = np.zeros_like(table)
    slope[:, :-1] = table[:, 1:] - table[:, :-1]
    low = table.reshape(-1, 2).T.copy()
    rise = slope.reshape(-1, 2).T.copy()

    row = np.asarray(bank, dtype=np.int64) * 64 + index
    gain_i = low[0][row] + fixed.rnd(rise[0][row] * fraction, 9)
    gain_q = low[1][row] + fixed.rnd(rise[1][row] * fraction, 9)
    return gain_i, gain_q


def predistort(z_i, z_q, bank, branch_en, sample_delay, envelope_delay, bypass, lut):
    """Actuator output y[j] and its saturation flags, with the settings given per sample j.

    sample_delay and envelope_delay have shape (8, J); bank, branch_en and bypass shape (J,).
    """
    count = len(z_i)
    magnitude = fixed.magnitude(z_i, z_q)
    acc_i = np.zeros(count, dtype=np.int64)
    acc_q = np.zeros(count, dtype=np.int64)
    if lut is None:
        if not np.all(bypass):
            raise ValueError("a pair runs through the LUT, but no LUT contents were given")
    else:
        lut = np.asarray(lut, dtype=np.int64)
        for branch in range(8):
            enabled = ((branch_en >> branch) & 1).astype(bool)
            if not enabled.any():
                continue
            x_i = _delayed(z_i, sample_delay[branch])
            x_q = _delayed(z_q, sample_delay[branch])
            envelope = _delayed(magnitude, envelope_delay[branch])
            gain_i, gain_q = lut_gain(lut, bank, branch, envelope)
            r_i = fixed.rnd(x_i * gain_i - x_q * gain_q, 10)
            r_q = fixed.rnd(x_i * gain_q + x_q * gain_i, 10)
            acc_i += np.where(enabled, r_i, 0)
            acc_q += np.where(enabled, r_q, 0)
    y_i, sat_i = fixed.sat16(fixed.rnd(acc_i, 4))
    y_q, sat_q = fixed.sat16(fixed.rnd(acc_q, 4))
    saturated = (sat_i | sat_q) & ~bypass
    y_i = np.where(bypass, z_i, y_i)
    y_q = np.where(bypass, z_q, y_q)
    return y_i, y_q, saturated


@dataclass
class ChainResult:
    """Model outputs of one chain, indexed by strobe k, composite sample n or DAC sample j."""

    x: list
    accepted: np.ndarray
    underflow: np.ndarray
    u: list
    w: list
    g: list
    s_i: np.ndarray
    s_q: np.ndarray
    sum_sat: np.ndarray
    z_i: np.ndarray
    z_q: np.ndarray
    hb_sat: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    dpd_sat: np.ndarray
    dac_i: np.ndarray
    dac_q: np.ndarray
    out_sat: np.ndarray
    dac_valid: np.ndarray

    @property
    def pairs(self):
        """DAC pairs as (i0, q0, i1, q1), one row per pair n."""
        return np.stack(
            [self.dac_i[0::2], self.dac_q[0::2], self.dac_i[1::2], self.dac_q[1::2]], axis=1
        )

    @property
    def words(self):
        """DAC words {Q1, I1, Q0, I0} of each pair."""
        return fixed.pack_pair(self.dac_i[0::2], self.dac_q[0::2], self.dac_i[1::2], self.dac_q[1::2])

    def events(self):
        return {
            "underflow": self.underflow.sum(axis=1).tolist(),
            "sum_sat": int(self.sum_sat.sum()),
            "hb_sat": int(self.hb_sat.sum()),
            "dpd_sat": int(self.dpd_sat.sum()),
            "out_sat": int(self.out_sat.sum()),
        }


def run_chain(carriers, schedule, lut=None, valid=None):
    """Compute one chain from its carrier samples at strobes 0..K-1.

    carriers: two complex sequences, or (I, Q) tuples of integer sequences, of length K, the tdata offered at each
    strobe. valid: two boolean sequences, tvalid at each strobe (all high if omitted).
    schedule: Schedule of the chain. lut: (bank, branch, entry, rail) int array.
    """
    rails = []
    for samples in carriers:
        if isinstance(samples, tuple):
            rails.append((np.asarray(samples[0], dtype=np.int64), np.asarray(samples[1], dtype=np.int64)))
        else:
            samples = np.asarray(samples, dtype=complex)
            rails.append((samples.real.astype(np.int64), samples.imag.astype(np.int64)))
    strobes = len(rails[0][0])
    if valid is None:
        valid = [np.ones(strobes, dtype=bool)] * 2
    valid = [np.asarray(v, dtype=bool) for v in valid]
    count = 3 * strobes

    strobe_segment = schedule.segment_of_strobe(np.arange(strobes))
    segment = schedule.segment_of_sample(np.arange(count))
    configs = schedule.configs

    x_list, u_list, w_list, g_list = [], [], [], []
    accepted = np.zeros((2, strobes), dtype=bool)
    underflow = np.zeros((2, strobes), dtype=bool)
    sum_i = np.zeros(count, dtype=np.int64)
    sum_q = np.zeros(count, dtype=np.int64)
    for carrier in range(2):
        active_strobe = schedule.field(lambda c: c.carrier_active(carrier), strobe_segment).astype(bool)
        accepted[carrier] = active_strobe & valid[carrier]
        underflow[carrier] = active_strobe & ~valid[carrier]
        x_i = np.where(accepted[carrier], rails[carrier][0], 0)
        x_q = np.where(accepted[carrier], rails[carrier][1], 0)
        x_list.append((x_i, x_q))

        classes = schedule.field(lambda c: c.carriers[carrier].bw_class, segment)
        u_i = interpolate_rail(x_i, classes)
        u_q = interpolate_rail(x_q, classes)
        u_list.append((u_i, u_q))

        fcw = schedule.field(lambda c: c.carriers[carrier].nco_fcw, segment)
        reset = np.zeros(count, dtype=bool)
        for index, (k0, config) in enumerate(schedule.entries[1:], start=1):
            previous = configs[index - 1]
            changed = config.carriers[carrier].nco_fcw != previous.carriers[carrier].nco_fcw
            activated = config.carrier_active(carrier) and not previous.carrier_active(carrier)
            changed |= config.wide != previous.wide
            if (changed or activated) and 3 * k0 < count:
                reset[3 * k0] = True
        cos, sin = nco_cos_sin(nco_phase(fcw, reset))
        w_i, w_q = mix(u_i, u_q, cos, sin)
        w_list.append((w_i, w_q))

        gain = schedule.field(lambda c: c.carriers[carrier].gain, segment)
        g_i, g_q, _ = apply_gain(w_i, w_q, gain)
        active = schedule.field(lambda c: c.carrier_active(carrier), segment).astype(bool)
        g_i = np.where(active, g_i, 0)
        g_q = np.where(active, g_q, 0)
        g_list.append((g_i, g_q))
        sum_i += g_i
        sum_q += g_q

    s_i, sat_i = fixed.sat16(sum_i)
    s_q, sat_q = fixed.sat16(sum_q)
    sum_sat = sat_i | sat_q

    # The CFR of this release passes composite samples through at its full depth.
    z_i, z_q, hb_sat = halfband(s_i, s_q)

    pair_of_sample = np.repeat(segment, 2)
    bank = schedule.field(lambda c: c.dpd.lut_bank, pair_of_sample)
    branch_en = schedule.field(lambda c: c.dpd.branch_en, pair_of_sample)
    bypass = schedule.field(lambda c: c.dpd.bypass, pair_of_sample).astype(bool)
    sample_delay = np.stack([schedule.field(lambda c, b=b: c.dpd.delays()[0][b], pair_of_sample) for b in range(8)])
    envelope_delay = np.stack([schedule.field(lambda c, b=b: c.dpd.delays()[1][b], pair_of_sample) for b in range(8)])
    y_i, y_q, dpd_sat = predistort(z_i, z_q, bank, branch_en, sample_delay, envelope_delay, bypass, lut)

    out_gain = schedule.field(lambda c: c.out_gain, pair_of_sample)
    o_i, o_q, out_sat = apply_gain(y_i, y_q, out_gain)
    enabled = schedule.field(lambda c: c.enable, pair_of_sample).astype(bool)
    dac_i = np.where(enabled, o_i, 0)
    dac_q = np.where(enabled, o_q, 0)
    out_sat = out_sat & enabled
    dac_valid = schedule.field(lambda c: c.enable, segment).astype(bool)

    return ChainResult(
        x=x_list,
        accepted=accepted,
        underflow=underflow,
        u=u_list,
        w=w_list,
        g=g_list,
        s_i=s_i,
        s_q=s_q,
        sum_sat=sum_sat,
        z_i=z_i,
        z_q=z_q,
        hb_sat=hb_sat,
        y_i=y_i,
        y_q=y_q,
        dpd_sat=dpd_sat,
        dac_i=dac_i,
        dac_q=dac_q,
        out_sat=out_sat,
        dac_valid=dac_valid,
    )
