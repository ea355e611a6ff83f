"""Transmit path of a wide pair, and of a pair that changes between the two modes."""

from dataclasses import dataclass, replace

import numpy as np

from . import fixed, tables
from .transmit import apply_gain, halfband, interpolate_rail, mix, nco_cos_sin, nco_phase, predistort, run_chain

RATIO = 6
LANES = 2
DAC_LANES = 4


@dataclass
class WideResult:
    """Model outputs of a wide chain.

    Carrier samples are indexed by strobe k, wide composite samples by w = 6k + p = 2m + l
    and wide DAC samples by v = 4m + i, where m is the clock of the DAC port row.
    """

    x: list
    accepted: np.ndarray
    underflow: np.ndarray
    u: list
    w: list
    g: list
    s_i: np.ndarray
    s_q: np.ndarray
    sum_sat: np.ndarray
    c_i: np.ndarray
    c_q: np.ndarray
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
    cfr: object = None

    def _port(self, first):
        return np.stack(
            [self.dac_i[first::4], self.dac_q[first::4], self.dac_i[first + 1::4], self.dac_q[first + 1::4]],
            axis=1,
        )

    @property
    def lead_pairs(self):
        """Lead DAC port per clock m as (i0, q0, i1, q1), samples 4m and 4m + 1."""
        return self._port(0)

    @property
    def partner_pairs(self):
        """Partner DAC port per clock m, samples 4m + 2 and 4m + 3."""
        return self._port(2)

    @property
    def rows(self):
        """All four samples of clock m as (i0, q0, ..., i3, q3)."""
        return np.concatenate([self.lead_pairs, self.partner_pairs], axis=1)

    @property
    def lead_words(self):
        pairs = self.lead_pairs
        return fixed.pack_pair(pairs[:, 0], pairs[:, 1], pairs[:, 2], pairs[:, 3])

    @property
    def partner_words(self):
        pairs = self.partner_pairs
        return fixed.pack_pair(pairs[:, 0], pairs[:, 1], pairs[:, 2], pairs[:, 3])

    def events(self):
        """Events of the wide chain, all counted on the lead."""
        events = {
            "underflow": self.underflow.sum(axis=1).tolist(),
            "sum_sat": int(self.sum_sat.sum()),
            "hb_sat": int(self.hb_sat.sum()),
            "dpd_sat": int(self.dpd_sat.sum()),
            "out_sat": int(self.out_sat.sum()),
        }
        if self.cfr is not None:
            events["cfr_miss"] = self.cfr.miss_counts
            events["clip"] = self.cfr.clip_count
        return events


def _rails(carriers):
    rails = []
    for samples in carriers:
        if isinstance(samples, tuple):
            rails.append((np.asarray(samples[0], dtype=np.int64), np.asarray(samples[1], dtype=np.int64)))
        else:
            samples = np.asarray(samples, dtype=complex)
            rails.append((samples.real.astype(np.int64), samples.imag.astype(np.int64)))
    return rails


def wide_taps():
    taps = tables.load().get("duc_wide")
    if taps is None:
        raise NotImplementedError("the Constant tables document has no wide DUC tables yet")
    return taps


def nco_reset_points(schedule, carrier, count, ratio):
    """Composite samples where a commit restarts the carrier's NCO phase."""
    reset = np.zeros(count, dtype=bool)
    configs = schedule.configs
    for index, (k0, config) in enumerate(schedule.entries[1:], start=1):
        previous = configs[index - 1]
        changed = config.carriers[carrier].nco_fcw != previous.carriers[carrier].nco_fcw
        activated = config.carrier_active(carrier) and not previous.carrier_active(carrier)
        changed |= config.wide != previous.wide
        if (changed or activated) and ratio * k0 < count:
            reset[ratio * k0] = True
    return reset


def wide_duc(carriers, schedule, valid=None):
    """Carrier ports to the wide composite s[w], with every intermediate stream."""
    rails = _rails(carriers)
    strobes = len(rails[0][0])
    if valid is None:
        valid = [np.ones(strobes, dtype=bool)] * 2
    valid = [np.asarray(v, dtype=bool) for v in valid]
    count = RATIO * strobes
    strobe_segment = schedule.segment_of_strobe(np.arange(strobes))
    segment = schedule.segment_of_strobe(np.arange(count) // RATIO)
    taps = wide_taps()

    streams = {"x": [], "u": [], "w": [], "g": []}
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
        streams["x"].append((x_i, x_q))

        classes = schedule.field(lambda c: c.carriers[carrier].bw_class, segment)
        u_i = interpolate_rail(x_i, classes, taps, RATIO)
        u_q = interpolate_rail(x_q, classes, taps, RATIO)
        streams["u"].append((u_i, u_q))

        fcw = schedule.field(lambda c: c.carriers[carrier].nco_fcw, segment)
        reset = nco_reset_points(schedule, carrier, count, RATIO)
        cos, sin = nco_cos_sin(nco_phase(fcw, reset))
        w_i, w_q = mix(u_i, u_q, cos, sin)
        streams["w"].append((w_i, w_q))

        gain = schedule.field(lambda c: c.carriers[carrier].gain, segment)
        g_i, g_q, _ = apply_gain(w_i, w_q, gain)
        active = schedule.field(lambda c: c.carrier_active(carrier), segment).astype(bool)
        g_i = np.where(active, g_i, 0)
        g_q = np.where(active, g_q, 0)
        streams["g"].append((g_i, g_q))
        sum_i += g_i
        sum_q += g_q

    s_i, sat_i = fixed.sat16(sum_i)
    s_q, sat_q = fixed.sat16(sum_q)
    return streams, accepted, underflow, s_i, s_q, sat_i | sat_q


def wide_back_end(c_i, c_q, schedule, lut=None):
    """Half-band, predistorter and output gain of the wide composite after the CFR.

    Returns z, y, the DAC samples v and their events, with zero data where the chain is
    disabled. The settings of DAC sample v are those of strobe v // 12.
    """
    z_i, z_q, hb_sat = halfband(c_i, c_q)
    count = len(z_i)
    segment = schedule.segment_of_strobe(np.arange(count) // (2 * RATIO))
    field = schedule.field
    bank = field(lambda c: c.dpd.lut_bank, segment)
    branch_en = field(lambda c: c.dpd.branch_en, segment)
    bypass = field(lambda c: c.dpd.bypass, segment).astype(bool)
    sample_delay = np.stack([field(lambda c, b=b: c.dpd.delays()[0][b], segment) for b in range(8)])
    envelope_delay = np.stack([field(lambda c, b=b: c.dpd.delays()[1][b], segment) for b in range(8)])
    y_i, y_q, dpd_sat = predistort(z_i, z_q, bank, branch_en, sample_delay, envelope_delay, bypass, lut)

    out_gain = field(lambda c: c.out_gain, segment)
    o_i, o_q, out_sat = apply_gain(y_i, y_q, out_gain)
    enabled = field(lambda c: c.enable, segment).astype(bool)
    return z_i, z_q, hb_sat, y_i, y_q, dpd_sat, np.where(enabled, o_i, 0), np.where(enabled, o_q, 0), out_sat & enabled


def run_wide_chain(carriers, schedule, lut=None, valid=None, pulses=None):
    """Compute a wide chain from the samples at its lead's carrier ports at strobes 0..K-1.

    schedule holds the lead's configurations, which govern both halves. pulses holds the
    (lead, partner) pulse banks as cfr_wide.wide_banks takes them, and is needed only when a
    CFR stage or the clipper is on.
    """
    streams, accepted, underflow, s_i, s_q, sum_sat = wide_duc(carriers, schedule, valid)
    count = len(s_i)

    cfr_result = None
    if _cfr_used(schedule):
        from . import cfr, cfr_wide

        if pulses is None and any(config.enable and config.cfr.stages for config in schedule.configs):
            raise ValueError("a CFR stage is on, but no pulse banks were given")
        settings = cfr.CfrSettings.from_schedule(schedule, count, ratio=RATIO)
        cfr_result = cfr_wide.run_cfr_wide(s_i, s_q, settings, pulses)
        c_i, c_q = cfr_result.y_i, cfr_result.y_q
    else:
        c_i, c_q = s_i, s_q

    z_i, z_q, hb_sat, y_i, y_q, dpd_sat, dac_i, dac_q, out_sat = wide_back_end(c_i, c_q, schedule, lut)
    clocks = count // LANES
    dac_valid = schedule.field(lambda c: c.enable, schedule.segment_of_strobe(np.arange(clocks) // 3)).astype(bool)
    return WideResult(
        x=streams["x"],
        accepted=accepted,
        underflow=underflow,
        u=streams["u"],
        w=streams["w"],
        g=streams["g"],
        s_i=s_i,
        s_q=s_q,
        sum_sat=sum_sat,
        c_i=c_i,
        c_q=c_q,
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
        cfr=cfr_result,
    )


def _cfr_used(schedule):
    return any(config.enable and (config.cfr.stages or config.cfr.clip_enable) for config in schedule.configs)


# A pair across mode changes

def _only(schedule, wide):
    """The schedule with every entry of the other mode disabled."""
    from .config import Schedule

    return Schedule([(k0, config if bool(config.wide) == wide else replace(config, enable=False))
                     for k0, config in schedule.entries])


@dataclass
class PairResult:
    """DAC ports of both chains of a pair, per clock m, and which mode each clock is in."""

    lead_pairs: np.ndarray
    partner_pairs: np.ndarray
    lead_valid: np.ndarray
    partner_valid: np.ndarray
    wide: np.ndarray
    lead: object
    partner: object
    wide_chain: object

    @property
    def lead_words(self):
        p = self.lead_pairs
        return fixed.pack_pair(p[:, 0], p[:, 1], p[:, 2], p[:, 3])

    @property
    def partner_words(self):
        p = self.partner_pairs
        return fixed.pack_pair(p[:, 0], p[:, 1], p[:, 2], p[:, 3])


def run_pair(lead_carriers, partner_carriers, lead_schedule, partner_schedule, lead_lut=None, partner_lut=None,
             lead_valid=None, partner_valid=None, lead_pulses=None, partner_pulses=None, wide_pulses=None):
    """Both DAC ports of pair k over a run in which the lead's wide bit may change.

    The lead's wide bit decides the mode of each strobe. The normal-mode runs take the
    clocks of normal strobes and the wide run the clocks of wide strobes, each with the
    other mode's entries disabled, which is exact because a change of the wide bit is
    accepted only while both chains are disabled.
    """
    from . import cfr

    def normal(carriers, schedule, lut, valid, pulses):
        only = _only(schedule, False)
        if _cfr_used(only):
            return cfr.run_chain_cfr(carriers, only, pulses, lut=lut, valid=valid).chain
        return run_chain(carriers, only, lut=lut, valid=valid)

    lead = normal(lead_carriers, lead_schedule, lead_lut, lead_valid, lead_pulses)
    clocks = len(lead.pairs)
    wide_segment = lead_schedule.segment_of_strobe(np.arange(clocks) // 3)
    wide = lead_schedule.field(lambda c: int(c.wide), wide_segment).astype(bool)

    # The pair bit is the lead's; a partner entry under a wide lead entry is off
    from .config import Schedule

    if [k0 for k0, _ in partner_schedule.entries] != [k0 for k0, _ in lead_schedule.entries]:
        raise ValueError("the lead and the partner take their commits at the same strobes")
    partner_schedule = Schedule([
        (k0, replace(config, wide=lead_config.wide))
        for (k0, config), (_, lead_config) in zip(partner_schedule.entries, lead_schedule.entries)
    ])
    partner = normal(partner_carriers, partner_schedule, partner_lut, partner_valid, partner_pulses)

    lead_pairs = lead.pairs.copy()
    partner_pairs = partner.pairs.copy()
    lead_valid_out = lead.dac_valid.copy()
    partner_valid_out = partner.dac_valid.copy()
    partner_valid_out[wide] = False
    partner_pairs[wide] = 0

    wide_chain = None
    if wide.any():
        wide_chain = run_wide_chain(lead_carriers, _only(lead_schedule, True), lut=lead_lut, valid=lead_valid,
                                    pulses=wide_pulses)
        lead_pairs[wide] = wide_chain.lead_pairs[wide]
        partner_pairs[wide] = wide_chain.partner_pairs[wide]
        lead_valid_out[wide] = wide_chain.dac_valid[wide]
        partner_valid_out[wide] = wide_chain.dac_valid[wide]

    return PairResult(lead_pairs, partner_pairs, lead_valid_out, partner_valid_out, wide, lead, partner, wide_chain)
