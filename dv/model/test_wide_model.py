"""Checks of the wide-pair transmit model against the 400 MHz mode specification and SciPy."""

import numpy as np
import pytest
from scipy import signal

from mtp_model import UNITY_GAIN, CarrierConfig, ChainConfig, DpdConfig, Schedule, fixed, random_lut, run_chain
from mtp_model import stimulus, tables, transmit, wide

STROBES = 2000
WIDE_RATE_MHZ = 737.28
FULL_WIDE_RATE_MHZ = 1474.56


def wide_chain(*carriers, **chain):
    carriers = carriers or (CarrierConfig(True, 3, 0, UNITY_GAIN),)
    carriers = tuple(carriers) + (CarrierConfig(),) * (2 - len(carriers))
    return ChainConfig(enable=True, wide=True, carriers=carriers, **chain)


def fcw_wide(offset_hz):
    return stimulus.fcw_for(offset_hz, rate_hz=WIDE_RATE_MHZ * 1e6)


# DUC

@pytest.mark.parametrize("bw_class", [0, 1, 2, 3])
def test_wide_duc_matches_convolution(bw_class):
    """fcw = 0 and unity gain: the wide composite is the 108-tap convolution of x upsampled by six."""
    taps = tables.load()["duc_wide"][bw_class]
    rng = np.random.default_rng(20 + bw_class)
    for step, tolerance in ((4, 0), (1, 1)):
        span = 8000 // step
        x = step * (rng.integers(-span, span, STROBES) + 1j * rng.integers(-span, span, STROBES))
        config = wide_chain(CarrierConfig(True, bw_class, 0, UNITY_GAIN))
        result = wide.run_wide_chain([x, np.zeros(STROBES)], Schedule.fixed(config))
        assert np.abs(result.u[0][0]).max() <= 16384
        for rail, model in ((x.real, result.s_i), (x.imag, result.s_q)):
            upsampled = np.zeros(6 * STROBES, dtype=np.int64)
            upsampled[0::6] = rail.astype(np.int64)
            expected = (np.convolve(upsampled, taps)[: 6 * STROBES] + (1 << 14)) >> 15
            assert np.max(np.abs(model - expected)) <= tolerance


def wide_response(taps, edge_mhz, points=1 << 16):
    """Ripple and image rejection of a wide set from scipy.signal.freqz."""
    freq, response = signal.freqz(np.asarray(taps, dtype=float), worN=points, fs=WIDE_RATE_MHZ)
    magnitude = np.abs(response)
    band = magnitude[freq <= edge_mhz]
    stop = magnitude[freq >= 122.88 - edge_mhz]
    ripple = 20 * np.log10(band.max() / band.min())
    rejection = 20 * np.log10(6 * 32768 / stop.max())
    return ripple, rejection


@pytest.mark.parametrize("bw_class", [0, 1, 2, 3])
def test_wide_duc_image_rejection_and_ripple(bw_class):
    table = tables.load()
    taps = table["duc_wide"][bw_class]
    stated = table["duc_wide_figures"][bw_class]
    ripple, rejection = wide_response(taps, stated["passband_mhz"])

    assert np.array_equal(taps, taps[::-1])
    assert rejection >= 60.0, rejection
    assert ripple <= 0.1, ripple
    assert abs(ripple - stated["ripple_db"]) <= 0.0005 + 1e-9
    assert abs(rejection - stated["rejection_db"]) <= 0.05 + 1e-9
    for phase in range(6):
        assert abs(taps[phase::6].sum() - 32768) <= 600


def test_wide_duc_image_rejection_in_the_model_output():
    """A tone at the class 3 passband edge through the model, and its images at 122.88 MHz steps."""
    count = 8192
    cycles = 49.0 / 122.88
    x = stimulus.tone(count, cycles, amplitude=12000)
    result = wide.run_wide_chain([x, np.zeros(count)], Schedule.fixed(wide_chain()))
    out = (result.s_i + 1j * result.s_q)[6 * 64:]
    freq, power = signal.periodogram(out, fs=WIDE_RATE_MHZ, window="blackmanharris", detrend=False,
                                     return_onesided=False)
    carrier = power[np.abs(freq - 49.0) < 0.5].max()
    images = [power[np.abs(freq - (49.0 + shift)) < 0.5].max() for shift in (-122.88, 122.88, -245.76, 245.76)]
    assert 10 * np.log10(max(images) / carrier) <= -60.0


def test_wide_nco_example():
    """+150 MHz, fcw 0x34155555: lead phases 0, 0x682AAAAA, ... and partner 0x34155555, ..."""
    fcw = 0x34155555
    assert fcw == fcw_wide(150e6)
    phase = transmit.nco_phase(np.full(12, fcw), np.zeros(12, dtype=bool))
    assert phase[0::2][:3].tolist() == [0, 0x682AAAAA, 0xD0555554]
    assert phase[1::2][:3].tolist() == [0x34155555, 0x9C3FFFFF, 0x046AAAA9]


def test_wide_nco_restarts_at_the_commit_that_activates():
    """Phase of wide sample 6 k0 + i is i * fcw from a commit that makes the carrier active."""
    fcw = fcw_wide(-123e6)
    k0 = 40
    on = wide_chain(CarrierConfig(True, 3, fcw, UNITY_GAIN))
    schedule = Schedule([(0, ChainConfig(wide=True)), (k0, on)])
    reset = wide.nco_reset_points(schedule, 0, 6 * 200, wide.RATIO)
    assert np.flatnonzero(reset).tolist() == [6 * k0]
    x = np.full(200, 1000 + 0j)
    result = wide.run_wide_chain([x, np.zeros(200)], schedule)
    phase = transmit.nco_phase(np.full(6 * 200, fcw), reset)
    cos, sin = transmit.nco_cos_sin(phase)
    u_i, u_q = result.u[0]
    expected_i, _ = transmit.mix(u_i, u_q, cos, sin)
    assert np.array_equal(result.w[0][0][6 * k0:], expected_i[6 * k0:])
    assert (phase[6 * k0:6 * k0 + 6] == (np.arange(6) * fcw) % (1 << 32)).all()


def test_wide_nco_spurs():
    """Constant carriers at about +150 and -150 MHz, spurs from SciPy's periodogram.

    A constant input leaves the interpolator's images at multiples of 122.88 MHz from each
    carrier, which image rejection bounds (60 dB). Everything else is held to -80 dBc.
    """
    count = 4096
    fcws = [0x3415D3A1, 0xCBEA5F17]
    # Unity gain, because a gain of one half rounds every odd sample up and leaves a DC term
    # near -78 dBc that has nothing to do with the NCO.
    carriers = [CarrierConfig(True, 3, fcw, UNITY_GAIN) for fcw in fcws]
    level = np.full(count, 8000 + 0j)
    result = wide.run_wide_chain([level, level], Schedule.fixed(wide_chain(*carriers)))
    samples = (result.s_i + 1j * result.s_q)[6 * 64:6 * 64 + 16384]
    freq, power = signal.periodogram(samples, fs=WIDE_RATE_MHZ, window="blackmanharris", detrend=False,
                                     return_onesided=False)
    keep = np.ones(len(freq), dtype=bool)
    images = np.zeros(len(freq), dtype=bool)
    tones = []
    for fcw in fcws:
        signed = fcw - (1 << 32) if fcw & (1 << 31) else fcw
        centre = signed / 2**32 * WIDE_RATE_MHZ
        lobe = np.abs(freq - centre) < 0.5
        tones.append(power[lobe].max())
        keep &= ~lobe
        for step in range(-5, 6):
            if step:
                distance = (freq - centre - 122.88 * step + WIDE_RATE_MHZ / 2) % WIDE_RATE_MHZ - WIDE_RATE_MHZ / 2
                images |= np.abs(distance) < 0.5
    reference = min(tones)
    assert 10 * np.log10(power[images & keep].max() / reference) <= -60.0
    worst = 10 * np.log10(power[keep & ~images].max() / reference)
    assert worst <= -80.0, worst


@pytest.mark.parametrize("fcw", [0x3415D3A1, 0xCBEA5F17, 0x0B3A1D27])
def test_wide_nco_alone_spurs(fcw):
    """The phasor of the wide phases, without filter or mixer rounding."""
    phase = transmit.nco_phase(np.full(16384, fcw), np.zeros(16384, dtype=bool))
    cos, sin = transmit.nco_cos_sin(phase)
    freq, power = signal.periodogram(cos + 1j * sin, fs=WIDE_RATE_MHZ, window="blackmanharris", detrend=False,
                                     return_onesided=False)
    signed = fcw - (1 << 32) if fcw & (1 << 31) else fcw
    lobe = np.abs(freq - signed / 2**32 * WIDE_RATE_MHZ) < 0.5
    assert 10 * np.log10(power[~lobe].max() / power[lobe].max()) <= -80.0


def test_wide_and_normal_commit_at_the_same_row():
    """A commit at strobe k0 changes DAC row 3 k0 onward in both modes (the same clock at the port)."""
    rng = np.random.default_rng(7)
    x = rng.integers(-4000, 4000, STROBES) + 1j * rng.integers(-4000, 4000, STROBES)
    k0 = 500
    for config in (ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, 0, UNITY_GAIN), CarrierConfig())),
                   wide_chain()):
        schedule = Schedule([(0, config), (k0, replace_gain(config, 8192))])
        if config.wide:
            rows = wide.run_wide_chain([x, np.zeros(STROBES)], schedule).rows
            steady = wide.run_wide_chain([x, np.zeros(STROBES)], Schedule.fixed(config)).rows
        else:
            rows = run_chain([x, np.zeros(STROBES)], schedule).pairs
            steady = run_chain([x, np.zeros(STROBES)], Schedule.fixed(config)).pairs
        differs = np.flatnonzero(np.any(rows != steady, axis=1))
        assert differs[0] == 3 * k0


def replace_gain(config, gain):
    from dataclasses import replace

    return replace(config, out_gain=gain)


# Output stage of a wide chain

def constant_pair_result(rows, value, wide_rows=None):
    lead = np.full((rows, 4), value, dtype=np.int64)
    partner = np.full((rows, 4), value, dtype=np.int64)
    wide_mask = np.ones(rows, dtype=bool) if wide_rows is None else wide_rows
    valid = np.ones(rows, dtype=bool)
    return wide.PairResult(lead, partner, valid, valid.copy(), wide_mask, None, None, None)


def protect_run(pair, clocks, **kwargs):
    from mtp_model.protect import ProtectConfig, run_pair_protect

    lead_protect = kwargs.pop("lead_protect", Schedule.fixed(ProtectConfig()))
    partner_protect = kwargs.pop("partner_protect", Schedule.fixed(ProtectConfig()))
    return run_pair_protect(pair, lead_protect, partner_protect, clocks, latency=0, **kwargs)


def test_wide_pin_fault_example():
    """Lead pin high at the edge starting 2000: latch in 2002, R 12288, 8192, 4096, zero from 2008."""
    clocks = 2100
    pin = np.zeros(clocks, dtype=bool)
    pin[2000:] = True
    partner_pin = np.zeros(clocks, dtype=bool)
    partner_pin[500:] = True
    ports = protect_run(constant_pair_result(clocks, 1000), clocks, lead_pin=pin, partner_pin=partner_pin)
    assert ports.lead.latch[2002] and not ports.lead.latch[2001]
    assert ports.lead_ramp[2004:2009].tolist() == [16384, 12288, 8192, 4096, 0]
    assert ports.lead_pairs[2005].tolist() == [750] * 4 and ports.partner_pairs[2005].tolist() == [750] * 4
    assert ports.partner_pairs[2007].tolist() == [250] * 4
    assert not ports.lead_pairs[2008:].any() and not ports.partner_pairs[2008:].any()
    assert first_index(~ports.lead_pa_en) == 2008
    assert not ports.partner.latch.any()
    assert not ports.partner_pa_en.any() and not ports.partner_ramp.any()
    assert ports.partner_valid.all() and ports.lead_valid.all()


def first_index(mask):
    hits = np.flatnonzero(mask)
    return int(hits[0]) if len(hits) else None


@pytest.mark.parametrize("column", [0, 2, 4, 6])
def test_wide_peak_on_any_of_four_samples(column):
    from mtp_model.protect import ProtectConfig

    clocks = 400
    pair = constant_pair_result(clocks, 10)
    t0 = 300
    rows = np.concatenate([pair.lead_pairs, pair.partner_pairs], axis=1)
    rows[t0, column] = 5000
    pair = wide.PairResult(rows[:, :4], rows[:, 4:], pair.lead_valid, pair.partner_valid, pair.wide, None, None, None)
    config = ProtectConfig(protect_enable=True, peak_threshold=4999 ** 2, avg_threshold=2 ** 32 - 1)
    ports = protect_run(pair, clocks, lead_protect=Schedule.fixed(config), partner_protect=Schedule.fixed(config))
    assert np.flatnonzero(ports.lead.peak_event).tolist() == [t0]
    assert ports.lead.bits[t0 + 1].tolist() == [False, True, False]
    assert first_index(ports.lead_ramp == 0) == t0 + 7
    # 64 samples from the pair leaving the predistorter eight clocks before the port
    assert 4 * (t0 + 7 - (t0 - 8)) <= 64
    assert not ports.partner.latch.any()


def test_wide_average_is_the_mean_of_four_samples():
    from mtp_model.protect import ProtectConfig

    clocks = 1024
    rng = np.random.default_rng(11)
    rows = rng.integers(-20000, 20000, size=(clocks, 8))
    window = 4
    p = rows.astype(np.float64) ** 2
    sample_power = p[:, 0::2] + p[:, 1::2]
    means = np.floor(sample_power.reshape(-1, 1 << window, 4).mean(axis=(1, 2))).astype(np.int64)
    threshold = int(np.median(means))
    valid = np.ones(clocks, dtype=bool)
    pair = wide.PairResult(rows[:, :4], rows[:, 4:], valid, valid, valid.copy(), None, None, None)
    config = ProtectConfig(protect_enable=True, avg_window_log2=window, avg_threshold=threshold,
                           peak_threshold=2 ** 32 - 1)
    ports = protect_run(pair, clocks, lead_protect=Schedule.fixed(config))
    ends = np.arange((1 << window) - 1, clocks, 1 << window)
    assert np.array_equal(np.flatnonzero(ports.lead.average_event), ends[means > threshold])
    first_end = ends[means > threshold][0]
    assert ports.lead.bits[first_end + 2, 2] and not ports.lead.bits[first_end + 1].any()
    assert first_index(ports.lead_ramp == 0) == first_end + 8


def test_wide_clocks_silence_the_partner_stage_and_normal_clocks_keep_it():
    """The partner's own pin latches only in its normal clocks, and its PA pins follow."""
    from mtp_model.protect import ProtectConfig

    clocks = 600
    wide_rows = np.zeros(clocks, dtype=bool)
    wide_rows[300:] = True
    pair = constant_pair_result(clocks, 100, wide_rows)
    partner_pin = np.zeros(clocks, dtype=bool)
    partner_pin[350:] = True
    ports = protect_run(pair, clocks, partner_pin=partner_pin,
                        partner_protect=Schedule.fixed(ProtectConfig(ramp_step=64)))
    assert not ports.partner.latch.any()
    assert ports.partner_ramp[299] == 16384 and not ports.partner_ramp[300:].any()
    assert ports.partner_pa_en[:300].all() and not ports.partner_pa_en[300:].any()
    assert np.array_equal(ports.partner_pairs[300:], ports.lead.pairs[300:, 4:])

    early = np.zeros(clocks, dtype=bool)
    early[100:] = True
    ports = protect_run(pair, clocks, partner_pin=early)
    assert ports.partner.latch[102:300].all() and ports.partner.latch[300:].all()
    assert np.flatnonzero(ports.partner.irq).tolist() == [102]
    assert ports.partner_pa_en[107] and not ports.partner_pa_en[108:].any()
    assert ports.partner_pairs[300:].any()


# Half-band and predistorter across four lanes

def test_wide_halfband_matches_upfirdn():
    """The wide composite through scipy.signal.upfirdn with the 19 taps, rounded as z[2w] is."""
    x = stimulus.random_samples(9, STROBES, amplitude=6000)
    result = wide.run_wide_chain([x, np.zeros(STROBES)], Schedule.fixed(wide_chain()))
    taps = tables.load()["hb"]
    for composite, z in ((result.s_i, result.z_i), (result.s_q, result.z_q)):
        full = np.rint(signal.upfirdn(taps, composite.astype(float), up=2)[: 2 * len(composite)]).astype(np.int64)
        assert np.array_equal(z[0::2], np.clip((full[0::2] + (1 << 14)) >> 15, -32768, 32767))
        assert np.array_equal(z[1::2], full[1::2] >> 15)


def test_wide_halfband_response_scales_to_400_mhz():
    """At 1,474.56 Msps the taps pass 200 MHz and reject from 537.28 MHz, the normal figures doubled."""
    table = tables.load()
    stated = table["hb_figures"]
    taps = table["hb"] / 32768
    freq, response = signal.freqz(taps, worN=1 << 16, fs=FULL_WIDE_RATE_MHZ)
    magnitude = np.abs(response)
    edge = 2 * stated["passband_mhz"]
    band = magnitude[freq <= edge]
    ripple = 20 * np.log10(band.max() / band.min())
    rejection = 20 * np.log10(2 / magnitude[freq >= WIDE_RATE_MHZ - edge].max())
    assert edge == 200.0
    assert abs(ripple - stated["ripple_db"]) <= 0.00005 + 1e-9
    assert abs(rejection - stated["rejection_db"]) <= 0.05 + 1e-9


def port_view(stream, clocks):
    """Per clock m: lead s0, lead s1, partner s0, partner s1 of a wide output stream."""
    return [[int(stream[4 * m + i]) for i in range(4)] for m in range(clocks)]


def test_wide_predistorter_reaches_the_samples_of_the_lane_table():
    """Each of the four outputs of clock m from the samples named in the specification's table.

    The table names samples by half, port sample and clock; this transcription reads them from
    the port view and so never forms the index v - d.
    """
    rng = np.random.default_rng(12)
    clocks = 600
    z_i = rng.integers(-20000, 20000, 4 * clocks)
    z_q = rng.integers(-20000, 20000, 4 * clocks)
    lut = random_lut(rng, spread=3000)
    config = DpdConfig(bypass=False, lut_bank=1, branch_en=0xFF, cross_d=(3, 1, 2, 0), cross_e=(1, 3, 0, 2))
    count = 4 * clocks
    sample_delay, envelope_delay = config.delays()
    y_i, y_q, _ = transmit.predistort(
        z_i, z_q, np.full(count, 1), np.full(count, 0xFF),
        np.repeat(np.array(sample_delay)[:, None], count, 1), np.repeat(np.array(envelope_delay)[:, None], count, 1),
        np.zeros(count, dtype=bool), lut)

    lanes_i = port_view(z_i, clocks)
    lanes_q = port_view(z_q, clocks)
    # (port sample, clock offset) of z[v], z[v - 1], z[v - 2], z[v - 3] for output i
    reach = {
        0: [(0, 0), (3, -1), (2, -1), (1, -1)],
        1: [(1, 0), (0, 0), (3, -1), (2, -1)],
        2: [(2, 0), (1, 0), (0, 0), (3, -1)],
        3: [(3, 0), (2, 0), (1, 0), (0, 0)],
    }

    def sample(m, i, delay):
        port, offset = reach[i][delay]
        clock = m + offset
        if clock < 0:
            return 0, 0
        return lanes_i[clock][port], lanes_q[clock][port]

    for m in range(1, clocks):
        for i in range(4):
            total_i = total_q = 0
            for branch in range(8):
                x = sample(m, i, sample_delay[branch])
                e = sample(m, i, envelope_delay[branch])
                magnitude = min(int(np.floor(np.sqrt(e[0] ** 2 + e[1] ** 2))), 32767)
                index, fraction = magnitude >> 9, magnitude & 511
                low = lut[1, branch, index]
                high = lut[1, branch, min(index + 1, 63)]
                g_i = int(low[0]) + ((int(high[0] - low[0]) * fraction + 256) >> 9)
                g_q = int(low[1]) + ((int(high[1] - low[1]) * fraction + 256) >> 9)
                total_i += (x[0] * g_i - x[1] * g_q + 512) >> 10
                total_q += (x[0] * g_q + x[1] * g_i + 512) >> 10
            v = 4 * m + i
            assert y_i[v] == max(-32768, min(32767, (total_i + 8) >> 4))
            assert y_q[v] == max(-32768, min(32767, (total_q + 8) >> 4))


def test_wide_bank_applies_per_clock():
    """A commit switching the LUT bank changes all four samples from clock 3 k0 on."""
    rng = np.random.default_rng(13)
    x = rng.integers(-6000, 6000, STROBES) + 1j * rng.integers(-6000, 6000, STROBES)
    lut = random_lut(rng, spread=3000)
    first = wide_chain(dpd=DpdConfig(bypass=False, lut_bank=0, branch_en=0xFF))
    second = wide_chain(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=0xFF))
    k0 = 700
    mixed = wide.run_wide_chain([x, np.zeros(STROBES)], Schedule([(0, first), (k0, second)]), lut=lut).rows
    bank0 = wide.run_wide_chain([x, np.zeros(STROBES)], Schedule.fixed(first), lut=lut).rows
    bank1 = wide.run_wide_chain([x, np.zeros(STROBES)], Schedule.fixed(second), lut=lut).rows
    assert np.array_equal(mixed[:3 * k0], bank0[:3 * k0])
    assert np.array_equal(mixed[3 * k0:], bank1[3 * k0:])


# A pair across mode changes

def test_pair_mode_change_splices_the_two_modes():
    """Normal chains, both disabled, the wide bit, then the wide chain; each span matches its own model."""
    rng = np.random.default_rng(14)
    strobes = 1500
    carriers = [stimulus.random_samples(seed, strobes, amplitude=5000) for seed in (21, 22, 23, 24)]
    lead_normal = ChainConfig(enable=True, carriers=(CarrierConfig(True, 3, stimulus.fcw_for(30e6)),
                                                     CarrierConfig(True, 1, stimulus.fcw_for(-60e6))))
    partner_normal = ChainConfig(enable=True, carriers=(CarrierConfig(True, 2, stimulus.fcw_for(-20e6)),
                                                        CarrierConfig()))
    lead_wide = wide_chain(CarrierConfig(True, 3, fcw_wide(-150e6)), CarrierConfig(True, 3, fcw_wide(150e6)),
                           out_gain=12000)
    a, b, c = 300, 533, 766
    lead_schedule = Schedule([(0, lead_normal), (a, ChainConfig()), (b, ChainConfig(wide=True)), (c, lead_wide)])
    partner_schedule = Schedule([(0, partner_normal), (a, ChainConfig()), (b, ChainConfig(wide=True)),
                                 (c, ChainConfig(wide=True))])
    pair = wide.run_pair(carriers[0:2], carriers[2:4], lead_schedule, partner_schedule)

    alone_lead = run_chain(carriers[0:2], Schedule([(0, lead_normal), (a, ChainConfig())]))
    alone_partner = run_chain(carriers[2:4], Schedule([(0, partner_normal), (a, ChainConfig())]))
    alone_wide = wide.run_wide_chain(carriers[0:2], Schedule([(0, ChainConfig(wide=True)), (c, lead_wide)]))
    rows = 3 * strobes
    assert np.array_equal(pair.lead_pairs[:3 * b], alone_lead.pairs[:3 * b])
    assert np.array_equal(pair.partner_pairs[:3 * b], alone_partner.pairs[:3 * b])
    assert np.array_equal(pair.lead_pairs[3 * b:], alone_wide.lead_pairs[3 * b:rows])
    assert np.array_equal(pair.partner_pairs[3 * b:], alone_wide.partner_pairs[3 * b:rows])
    assert not pair.lead_pairs[3 * a + 20:3 * c].any() and not pair.partner_pairs[3 * a + 20:3 * c].any()
    assert pair.lead_valid[:3 * a].all() and not pair.lead_valid[3 * a:3 * c].any() and pair.lead_valid[3 * c:].all()
    assert np.array_equal(pair.partner_valid, pair.lead_valid)
    assert pair.wide[3 * b:].all() and not pair.wide[:3 * b].any()
    # The wide span has carrier power on both ports
    assert np.abs(pair.partner_pairs[3 * c + 100:]).max() > 1000


def test_partner_ports_ignored_in_wide_mode():
    strobes = 600
    lead = [stimulus.random_samples(31, strobes), stimulus.random_samples(32, strobes)]
    config = wide_chain(CarrierConfig(True, 3, fcw_wide(-100e6)), CarrierConfig(True, 3, fcw_wide(100e6)))
    partner_config = replace_enable(config)
    schedule = Schedule.fixed(config)
    first = wide.run_pair(lead, [np.zeros(strobes)] * 2, schedule, Schedule.fixed(partner_config))
    other = wide.run_pair(lead, [stimulus.random_samples(33, strobes)] * 2, schedule, Schedule.fixed(partner_config))
    assert np.array_equal(first.lead_pairs, other.lead_pairs)
    assert np.array_equal(first.partner_pairs, other.partner_pairs)
    assert first.partner.accepted.sum() == 0


def replace_enable(config):
    from dataclasses import replace

    return replace(config, enable=True, carriers=(CarrierConfig(True, 0, 0), CarrierConfig(True, 0, 0)))


def test_wide_events_count_both_lanes_once():
    strobes = 400
    loud = np.full(strobes, 30000 + 30000j)
    valid = [np.ones(strobes, dtype=bool), np.ones(strobes, dtype=bool)]
    valid[1][100:110] = False
    config = wide_chain(CarrierConfig(True, 3, 0), CarrierConfig(True, 3, fcw_wide(50e6)))
    result = wide.run_wide_chain([loud, loud], Schedule.fixed(config), valid=valid)
    events = result.events()
    assert events["underflow"] == [0, 10]
    assert events["sum_sat"] == int(result.sum_sat.sum()) and result.sum_sat[1::2].any()


def test_wide_out_sat_counts_saturated_samples():
    """Impulses of 20000 into the half-band with a gain of 2.0: out_sat counts each saturated DAC sample once.

    An impulse at composite sample w comes out unfiltered as z[2w + 9] and saturates it. A lone
    impulse reaches an even sample through one tap of at most 20224, which stays below 16385,
    but two adjacent impulses meet the two centre taps together in z[2w + 10] and saturate it
    too. The saturated samples and their ports in clock m = v // 4 are then:

    ========  =====  ======================================  =========================
    w         rail   saturated v                             clock m, port samples
    ========  =====  ======================================  =========================
    40        I      89                                      22: lead s1
    81        Q      171                                     42: partner s1
    119, 120  I      247, 248, 249                           61: partner s1, 62: lead s0 and s1
    200, 201  I      409, 410, 411                           102: lead s1, partner s0 and s1
    ========  =====  ======================================  =========================
    """
    even_taps = tables.load()["hb"][0::2]
    assert sorted(even_taps)[-2:] == [20224, 20224] and even_taps[4] == even_taps[5]

    clocks = 160
    s_i = np.zeros(2 * clocks, dtype=np.int64)
    s_q = np.zeros(2 * clocks, dtype=np.int64)
    s_i[[40, 119, 120, 200, 201]] = 20000
    s_q[81] = -20000
    config = ChainConfig(enable=True, wide=True, out_gain=32767)
    back = wide.wide_back_end(s_i, s_q, Schedule.fixed(config))
    out_sat = back[8]
    assert np.flatnonzero(out_sat).tolist() == [89, 171, 247, 248, 249, 409, 410, 411]

    # Lead and partner add their own saturated samples, and the lead counts both
    per_port = out_sat.reshape(-1, 4)
    lead = per_port[:, :2].sum(axis=1)
    partner = per_port[:, 2:].sum(axis=1)
    assert {m: (int(lead[m]), int(partner[m])) for m in np.flatnonzero(lead + partner)} == {
        22: (1, 0), 42: (0, 1), 61: (0, 1), 62: (2, 0), 102: (1, 2)}
    from dataclasses import replace

    quiet = wide.run_wide_chain([np.zeros(clocks // 3)] * 2, Schedule.fixed(config))
    assert replace(quiet, out_sat=out_sat).events()["out_sat"] == 8


def test_wide_out_sat_stops_with_chain_disable():
    """Samples of a disabled wide chain count no out_sat, even where y1 still saturates."""
    strobes = 200
    k1 = 120
    c_i = np.full(wide.RATIO * strobes, 20000, dtype=np.int64)
    c_q = np.zeros_like(c_i)
    enabled = ChainConfig(enable=True, wide=True, out_gain=2 * UNITY_GAIN)
    schedule = Schedule([(0, enabled), (k1, ChainConfig(enable=False, wide=True, out_gain=2 * UNITY_GAIN))])
    back = wide.wide_back_end(c_i, c_q, schedule)
    y_i, y_q, out_sat = back[3], back[4], back[8]
    start = 2 * wide.RATIO * k1

    # DC at 2.0 clamps every settled sample, and y1 still clamps after the disable
    _, _, unmasked = transmit.apply_gain(y_i, y_q, 2 * UNITY_GAIN)
    assert out_sat[100:start].all()
    assert unmasked[start:].any()
    assert not out_sat[start:].any()
    assert not back[6][start:].any() and not back[7][start:].any()


def test_average_block_across_a_mode_change():
    """A block that spans the change sums the partner only in wide clocks and shifts by the end clock's mode."""
    from mtp_model.protect import run_protect

    clocks = 256
    window = 7
    rng = np.random.default_rng(15)
    rows = rng.integers(-9000, 9000, size=(clocks, 8))
    mode = np.zeros(clocks, dtype=bool)
    mode[200:] = True
    p = rows.astype(np.int64) ** 2
    power = p[:, 0::2] + p[:, 1::2]
    block = slice(128, 256)
    total = int(power[block, :2].sum() + power[block, 2:][mode[block]].sum())
    mean = total >> (window + 2)
    settings = {"ramp_step": np.zeros(clocks), "protect_enable": np.ones(clocks), "avg_window_log2": np.full(clocks, window),
                "avg_threshold": np.full(clocks, mean - 1), "peak_threshold": np.full(clocks, 2 ** 32 - 1)}
    result = run_protect(rows, np.ones(clocks, dtype=bool), settings, wide=mode)
    assert result.average_event[255]
    settings["avg_threshold"] = np.full(clocks, mean)
    result = run_protect(rows, np.ones(clocks, dtype=bool), settings, wide=mode)
    assert not result.average_event[255]


def test_partner_block_sum_runs_on_across_leaving_wide_mode():
    """The partner's detectors sum its own two samples in wide clocks too, under the lead's fields.

    The lead's window of 64 clocks ends partner blocks at 63, 127 and 191 while the pair is
    wide, and the partner's own window of 256 then ends the next block at 255, holding 64 clocks
    of which eight are wide.
    """
    from mtp_model.protect import ProtectConfig

    clocks = 600
    rng = np.random.default_rng(16)
    lead = rng.integers(-9000, 9000, size=(clocks, 4))
    partner = rng.integers(-9000, 9000, size=(clocks, 4))
    mode = np.zeros(clocks, dtype=bool)
    mode[:200] = True
    valid = np.ones(clocks, dtype=bool)
    pair = wide.PairResult(lead, partner, valid, valid.copy(), mode, None, None, None)
    p = partner.astype(np.int64) ** 2
    power = p[:, 0::2] + p[:, 1::2]
    block = int(power[192:256].sum()) >> 9
    own = ProtectConfig(protect_enable=True, avg_window_log2=8, avg_threshold=block - 1, peak_threshold=2 ** 32 - 1)
    lead_fields = ProtectConfig(protect_enable=True, avg_window_log2=6, avg_threshold=0, peak_threshold=2 ** 32 - 1)
    ports = protect_run(pair, clocks, lead_protect=Schedule.fixed(lead_fields), partner_protect=Schedule.fixed(own))
    assert np.flatnonzero(ports.partner.average_event[:256]).tolist() == [63, 127, 191, 255]
    assert ports.partner.bits[257, 2] and not ports.partner.latch[:257].any()

    higher = ProtectConfig(protect_enable=True, avg_window_log2=8, avg_threshold=block, peak_threshold=2 ** 32 - 1)
    ports = protect_run(pair, clocks, lead_protect=Schedule.fixed(lead_fields), partner_protect=Schedule.fixed(higher))
    assert not ports.partner.average_event[255]


def test_full_scale_blocks_latch_both_halves_after_leaving_wide_mode():
    """W = 15: a wide block of full-scale samples sums to exactly 2^48 on the lead, and the
    partner's own block ends in the last wide clock, so its cause counts in the first normal one."""
    from mtp_model.protect import ProtectConfig

    start, end = 1 << 15, 1 << 16
    clocks = end + 8
    rows = np.zeros((clocks, 4), dtype=np.int64)
    rows[start:] = -32768
    mode = np.zeros(clocks, dtype=bool)
    mode[start:end] = True
    valid = np.ones(clocks, dtype=bool)
    pair = wide.PairResult(rows, rows.copy(), valid, valid.copy(), mode, None, None, None)
    config = ProtectConfig(protect_enable=True, avg_window_log2=15, avg_threshold=2 ** 31 - 1,
                           peak_threshold=2 ** 32 - 1)
    ports = protect_run(pair, clocks, lead_protect=Schedule.fixed(config), partner_protect=Schedule.fixed(config))
    assert ports.lead.power[start:end].sum() == 1 << 48
    assert ports.lead.average_event[end - 1] and ports.partner.average_event[end - 1]
    assert first_index(ports.lead.latch) == end + 1
    assert first_index(ports.partner.latch) == end + 1
