"""Checks of the transmit model against properties stated in the specification."""

from dataclasses import replace

import numpy as np
import pytest
from scipy import signal

from mtp_model import (
    UNITY_GAIN,
    CarrierConfig,
    ChainConfig,
    DpdConfig,
    Schedule,
    fixed,
    identity_lut,
    random_lut,
    run_chain,
    stimulus,
    tables,
)
from mtp_model import cfr, transmit

STROBES = 3000


def one_carrier(bw_class=3, fcw=0, gain=UNITY_GAIN, **chain):
    return ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, bw_class, fcw, gain), CarrierConfig()),
        **chain,
    )


def reference_halfband(s):
    """upfirdn of the half-band taps, rounded as the specification rounds z[2n]."""
    taps = tables.load()["hb"]
    full = signal.upfirdn(taps, s.astype(float), up=2)[: 2 * len(s)]
    full = np.rint(full).astype(np.int64)
    even = (full[0::2] + (1 << 14)) >> 15
    odd = full[1::2] >> 15
    z = np.empty(2 * len(s), dtype=np.int64)
    z[0::2] = np.clip(even, -32768, 32767)
    z[1::2] = odd
    return z


# Fixed-point helpers

def test_rounding_and_saturation():
    assert fixed.rnd(np.array([3, -3, 2, -2, 1, -1]), 1).tolist() == [2, -1, 1, -1, 1, 0]
    values, flags = fixed.sat16(np.array([40000, -40000, 5]))
    assert values.tolist() == [32767, -32768, 5]
    assert flags.tolist() == [True, True, False]


def test_magnitude_examples():
    assert fixed.magnitude(3, -4) == 5
    assert fixed.magnitude(32767, 32767) == 46339
    assert fixed.magnitude(-32768, -32768) == 46340
    rng = np.random.default_rng(3)
    i = rng.integers(-32768, 32768, 20000)
    q = rng.integers(-32768, 32768, 20000)
    m = fixed.magnitude(i, q)
    square = i * i + q * q
    assert np.all(m * m <= square) and np.all((m + 1) * (m + 1) > square)


# DUC

def test_nco_table_endpoints():
    cos, sin = transmit.nco_cos_sin(np.array([0, 1 << 30, 1 << 31, 3 << 30]))
    assert cos.tolist() == [32767, 0, -32767, 0]
    assert sin.tolist() == [0, 32767, 0, -32767]


def test_nco_accuracy():
    phase = np.random.default_rng(4).integers(0, 1 << 32, 50000)
    cos, sin = transmit.nco_cos_sin(phase)
    angle = 2 * np.pi * phase / 2**32
    assert np.max(np.abs(cos - 32767 * np.cos(angle))) < 3
    assert np.max(np.abs(sin - 32767 * np.sin(angle))) < 3


def test_nco_phase_accumulates_and_resets():
    fcw = np.full(10, 0x40000000)
    reset = np.zeros(10, dtype=bool)
    reset[6] = True
    phase = transmit.nco_phase(fcw, reset)
    assert phase.tolist() == [0, 1 << 30, 2 << 30, 3 << 30, 0, 1 << 30, 0, 1 << 30, 2 << 30, 3 << 30]


@pytest.mark.parametrize("bw_class", [0, 1, 2, 3])
def test_duc_matches_convolution(bw_class):
    """fcw = 0 and unity gain: the DUC is the filter convolution of the upsampled input.

    With inputs that are multiples of four the per-product shift is exact, so the
    composite equals numpy.convolve rounded at bit 15. With any input the two differ
    by at most one LSB. The NCO gives cos = 32767 at phase zero, so the mixer is exact
    only while |u| <= 16384, and the input is kept small enough for that.
    """
    taps = tables.load()["duc"][bw_class]
    rng = np.random.default_rng(10 + bw_class)
    for step, tolerance in ((4, 0), (1, 1)):
        span = 8000 // step
        x = step * (rng.integers(-span, span, STROBES) + 1j * rng.integers(-span, span, STROBES))
        result = run_chain([x, np.zeros(STROBES)], Schedule.fixed(one_carrier(bw_class)))
        assert np.abs(result.u[0]).max() <= 16384
        for rail, model in ((x.real, result.s_i), (x.imag, result.s_q)):
            upsampled = np.zeros(3 * STROBES, dtype=np.int64)
            upsampled[0::3] = rail.astype(np.int64)
            expected = (np.convolve(upsampled, taps)[: 3 * STROBES] + (1 << 14)) >> 15
            assert np.max(np.abs(model - expected)) <= tolerance


def test_halfband_matches_upfirdn():
    x = stimulus.random_samples(5, STROBES, amplitude=6000)
    result = run_chain([x, np.zeros(STROBES)], Schedule.fixed(one_carrier()))
    assert np.array_equal(result.z_i, reference_halfband(result.s_i))
    assert np.array_equal(result.z_q, reference_halfband(result.s_q))


def test_carrier_shift_frequency():
    """A positive fcw moves a DC carrier up by fcw * 368.64 MHz / 2^32."""
    offset = 40e6
    x = np.full(STROBES, 4000 + 0j)
    result = run_chain([x, np.zeros(STROBES)], Schedule.fixed(one_carrier(fcw=stimulus.fcw_for(offset))))
    tail = (result.s_i + 1j * result.s_q)[300:]
    spectrum = np.abs(np.fft.fft(tail * np.hanning(len(tail))))
    freq = np.fft.fftfreq(len(tail), 1 / 368.64e6)
    assert abs(freq[np.argmax(spectrum)] - offset) < 368.64e6 / len(tail) * 1.5


def test_gain_and_sum_saturation():
    x = np.full(STROBES, 30000 + 30000j)
    config = ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 3, 0, UNITY_GAIN), CarrierConfig(True, 3, 0, UNITY_GAIN)),
    )
    result = run_chain([x, x], Schedule.fixed(config))
    assert result.s_i[600:].tolist() == [32767] * (3 * STROBES - 600)
    assert result.sum_sat[600:].all()
    assert result.events()["sum_sat"] == int(result.sum_sat.sum())


def test_inactive_carrier_contributes_zero():
    x = stimulus.random_samples(6, STROBES)
    solo = run_chain([x, np.zeros(STROBES)], Schedule.fixed(one_carrier(fcw=12345)))
    config = one_carrier(fcw=12345).with_carrier(1, enable=False, bw_class=2, gain=30000)
    masked = run_chain([x, stimulus.random_samples(7, STROBES)], Schedule.fixed(config))
    assert np.array_equal(solo.words, masked.words)


# Underflow

def test_underflow_inserts_zero_and_counts():
    x = stimulus.random_samples(8, STROBES)
    valid = np.ones(STROBES, dtype=bool)
    valid[100:110] = False
    valid[2000] = False
    result = run_chain([x, x], Schedule.fixed(one_carrier()), valid=[valid, np.zeros(STROBES, dtype=bool)])
    assert result.events()["underflow"] == [11, 0]
    assert np.all(result.x[0][0][~valid] == 0)
    zeroed = np.where(valid, x, 0)
    reference = run_chain([zeroed, np.zeros(STROBES)], Schedule.fixed(one_carrier()))
    assert np.array_equal(result.words, reference.words)


# Predistorter

def test_identity_lut_gives_input():
    rng = np.random.default_rng(9)
    count = 20000
    z_i = rng.integers(-32768, 32768, count)
    z_q = rng.integers(-32768, 32768, count)
    ones = np.ones(count, dtype=np.int64)
    delays = np.tile(np.arange(8)[:, None] % 4, (1, count))
    y_i, y_q, saturated = transmit.predistort(
        z_i, z_q, 0 * ones, ones, delays, delays, np.zeros(count, dtype=bool), identity_lut()
    )
    assert np.array_equal(y_i, z_i) and np.array_equal(y_q, z_q)
    assert not saturated.any()


def test_identity_lut_equals_bypass_at_dac():
    x = stimulus.nr_carrier(11, symbols=1)
    strobes = len(x)
    bypass = run_chain([x, np.zeros(strobes)], Schedule.fixed(one_carrier()))
    lut_config = one_carrier(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1))
    through = run_chain([x, np.zeros(strobes)], Schedule.fixed(lut_config), lut=identity_lut())
    assert np.array_equal(bypass.words, through.words)
    assert np.abs(bypass.dac_i).max() > 1000


def test_lut_interpolation_example():
    lut = np.zeros((2, 8, 64, 2), dtype=np.int64)
    lut[0, 0, 3] = (16384, 0)
    lut[0, 0, 4] = (8192, 512)
    magnitude = np.array([3 * 512, 3 * 512 + 256, 3 * 512 + 511, 40000])
    gain_i, gain_q = transmit.lut_gain(lut, np.zeros(4, dtype=np.int64), 0, magnitude)
    assert gain_i.tolist() == [16384, 12288, 16384 + fixed.rnd(-8192 * 511, 9), 0]
    assert gain_q.tolist() == [0, 256, fixed.rnd(512 * 511, 9), 0]



def lut_gain_plain(lut, bank, branch, magnitude):
    """The LUT interpolation read entry by entry, to hold the table form to."""
    clipped = np.minimum(magnitude, 32767)
    index = clipped >> 9
    fraction = clipped & 511
    upper = np.minimum(index + 1, 63)
    low = lut[bank, branch, index]
    high = lut[bank, branch, upper]
    gain_i = low[:, 0] + fixed.rnd((high[:, 0] - low[:, 0]) * fraction, 9)
    gain_q = low[:, 1] + fixed.rnd((high[:, 1] - low[:, 1]) * fraction, 9)
    return gain_i, gain_q


def test_lut_gain_matches_plain_reading():
    rng = np.random.default_rng(8)
    lut = rng.integers(-(1 << 15), 1 << 15, (4, 8, 64, 2))
    edges = np.array([0, 1, 511, 512, 62 * 512 + 511, 63 * 512, 32767, 32768, 65535])
    magnitude = np.concatenate([edges, rng.integers(0, 1 << 16, 20000)])
    bank = rng.integers(0, 4, len(magnitude))
    for branch in range(8):
        fast = transmit.lut_gain(lut, bank, branch, magnitude)
        plain = lut_gain_plain(lut, bank, branch, magnitude)
        assert np.array_equal(fast[0], plain[0]) and np.array_equal(fast[1], plain[1]), branch


def test_branch_delays_and_banks():
    """One unity entry on branch b with delay d gives z[j - d]; the bank follows the pair."""
    x = stimulus.random_samples(12, STROBES, amplitude=4000)
    lut = np.zeros((2, 8, 64, 2), dtype=np.int64)
    lut[1, 6, :, 0] = UNITY_GAIN
    config = one_carrier(dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=1 << 6, cross_d=(0, 0, 3, 0), cross_e=(0, 0, 1, 0)))
    result = run_chain([x, np.zeros(STROBES)], Schedule.fixed(config), lut=lut)
    assert np.array_equal(result.y_i[3:], result.z_i[:-3])
    assert np.array_equal(result.y_i[:3], [0, 0, 0])
    other = run_chain([x, np.zeros(STROBES)], Schedule.fixed(config.__class__(**{**config.__dict__, "dpd": DpdConfig(bypass=False, lut_bank=0, branch_en=1 << 6)})), lut=lut)
    assert not other.y_i.any()


def test_dpd_saturation_counts():
    x = np.full(STROBES, 20000 + 0j)
    lut = np.zeros((2, 8, 64, 2), dtype=np.int64)
    lut[0, 0, :, 0] = 32767
    config = one_carrier(dpd=DpdConfig(bypass=False, lut_bank=0, branch_en=1))
    result = run_chain([x, np.zeros(STROBES)], Schedule.fixed(config), lut=lut)
    assert result.y_i.max() == 32767
    assert result.events()["dpd_sat"] == int(np.sum((result.z_i * 2 > 32767) | (result.z_i * 2 < -32768)))


def test_lut_required_outside_bypass():
    config = one_carrier(dpd=DpdConfig(bypass=False, branch_en=1))
    with pytest.raises(ValueError):
        run_chain([np.zeros(10), np.zeros(10)], Schedule.fixed(config))


# Output stage

def test_output_gain_and_disabled_chain():
    x = stimulus.random_samples(13, STROBES, amplitude=9000)
    base = run_chain([x, np.zeros(STROBES)], Schedule.fixed(one_carrier()))
    loud = run_chain([x, np.zeros(STROBES)], Schedule.fixed(one_carrier(out_gain=4 * UNITY_GAIN - 1)))
    expected, flags = fixed.sat16(fixed.rnd(base.y_i * (4 * UNITY_GAIN - 1), 14))
    assert np.array_equal(loud.dac_i, expected)
    assert loud.events()["out_sat"] > 0
    off = run_chain([x, np.zeros(STROBES)], Schedule.fixed(ChainConfig(enable=False)))
    assert not off.dac_valid.any() and not off.dac_i.any()
    assert off.accepted.sum() == 0


def test_out_sat_counts_samples():
    """Each saturated DAC sample counts one, whichever sample of its pair it is."""
    # Pair 0: only sample 1 clamps. Pair 1: both clamp. Pair 2: only sample 0, on the Q rail.
    y_i = np.array([100, 20000, -20000, 16384, 0, -300])
    y_q = np.array([0, 0, 0, 0, -16385, 0])
    _, _, flags = transmit.apply_gain(y_i, y_q, 2 * UNITY_GAIN)
    assert flags.tolist() == [False, True, True, True, True, False]

    # A half-rate tone gives z[2n] near 0 and z[2n + 1] = +-A, so at 2.0 only sample 1 clamps
    x = np.full(STROBES, 20000 + 0j)
    config = one_carrier(bw_class=0, fcw=0x80000000, out_gain=2 * UNITY_GAIN)
    result = run_chain([x, np.zeros(STROBES)], Schedule.fixed(config))
    assert result.out_sat.shape == (6 * STROBES,)
    assert not result.out_sat[0::2][100:].any()
    assert result.out_sat[1::2][100:].all()

    def clamps(value):
        scaled = (value * 2 * UNITY_GAIN + 8192) >> 14
        return not -32768 <= scaled <= 32767

    plain = sum(1 for i, q in zip(result.y_i.tolist(), result.y_q.tolist()) if clamps(i) or clamps(q))
    assert result.events()["out_sat"] == plain


def test_out_sat_stops_with_chain_disable():
    """Pairs of a disabled chain count no out_sat, even while the filter tail still reaches y."""
    x = np.full(STROBES, 20000 + 0j)
    enabled = one_carrier(bw_class=0, out_gain=2 * UNITY_GAIN)
    k1 = 1000
    schedule = Schedule([(0, enabled), (k1, replace(enabled, enable=False))])
    result = run_chain([x, np.zeros(STROBES)], schedule)
    start = 3 * k1

    # DC at 2.0 clamps both samples of every settled pair before the disable
    assert result.out_sat[200 : 2 * start].all()
    assert result.dac_valid[:start].sum() == start

    # The tail still saturates y1, but the disabled pairs count nothing
    _, _, unmasked = transmit.apply_gain(result.y_i, result.y_q, 2 * UNITY_GAIN)
    assert unmasked[2 * start :].any()
    assert not result.out_sat[2 * start :].any()
    assert not result.dac_valid[start:].any() and not result.dac_i[2 * start :].any()
    assert result.events()["out_sat"] == int(unmasked[: 2 * start].sum())

    # The CFR path applies the same mask
    with_cfr = cfr.run_chain_cfr([x, np.zeros(STROBES)], schedule, np.zeros((2, 255, 2)))
    assert np.array_equal(with_cfr.chain.out_sat, result.out_sat)


# Commits

def test_commit_splits_at_sample_index():
    x = stimulus.random_samples(14, STROBES)
    first = one_carrier(fcw=stimulus.fcw_for(10e6), gain=12000)
    second = one_carrier(bw_class=1, fcw=stimulus.fcw_for(-20e6), gain=20000)
    k0 = 1234
    joined = run_chain([x, np.zeros(STROBES)], Schedule([(0, first), (k0, second)]))
    before = run_chain([x, np.zeros(STROBES)], Schedule.fixed(first))
    assert np.array_equal(joined.words[: 3 * k0], before.words[: 3 * k0])
    assert not np.array_equal(joined.words[3 * k0 :], before.words[3 * k0 :])


def test_nco_phase_rule_on_commit():
    """The phase restarts on a new fcw or activation and continues across other commits."""
    x = np.full(STROBES, 5000 + 0j)
    fcw = stimulus.fcw_for(17e6)
    base = one_carrier(fcw=fcw)
    k0 = 500
    gain_only = run_chain([x, np.zeros(STROBES)], Schedule([(0, base), (k0, base.with_carrier(0, gain=UNITY_GAIN - 1))]))
    phase = transmit.nco_phase(np.full(3 * STROBES, fcw), np.zeros(3 * STROBES, dtype=bool))
    cos, sin = transmit.nco_cos_sin(phase)
    w_i, _ = transmit.mix(gain_only.u[0][0], gain_only.u[0][1], cos, sin)
    assert np.array_equal(gain_only.w[0][0], w_i)

    retuned = run_chain([x, np.zeros(STROBES)], Schedule([(0, base), (k0, base.with_carrier(0, nco_fcw=fcw + 1))]))
    assert transmit.nco_phase(np.full(4, fcw + 1), np.array([True, False, False, False])).tolist()[1] == fcw + 1
    w = retuned.w[0]
    cos0, sin0 = transmit.nco_cos_sin(np.array([0]))
    expected_i, _ = transmit.mix(retuned.u[0][0][3 * k0 : 3 * k0 + 1], retuned.u[0][1][3 * k0 : 3 * k0 + 1], cos0, sin0)
    assert w[0][3 * k0] == expected_i[0]

    toggled = Schedule([(0, base), (k0, base.with_carrier(0, enable=False)), (2 * k0, base)])
    result = run_chain([x, np.zeros(STROBES)], toggled)
    assert not result.g[0][0][3 * k0 : 6 * k0].any()
    phase = transmit.nco_phase(np.full(3 * STROBES, fcw), np.arange(3 * STROBES) == 6 * k0)
    cos, sin = transmit.nco_cos_sin(phase)
    w_i, _ = transmit.mix(result.u[0][0], result.u[0][1], cos, sin)
    assert np.array_equal(result.w[0][0][6 * k0 :], w_i[6 * k0 :])


def test_random_configurations_are_deterministic():
    rng = np.random.default_rng(15)
    x = [stimulus.random_samples(16, STROBES), stimulus.random_samples(17, STROBES)]
    config = ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 2, 0x12345678, 15000), CarrierConfig(True, 0, 0xF0000000, 9000)),
        dpd=DpdConfig(bypass=False, lut_bank=1, branch_en=0xFF, cross_d=(1, 2, 3, 0), cross_e=(3, 2, 1, 0)),
    )
    lut = random_lut(rng)
    first = run_chain(x, Schedule.fixed(config), lut=lut)
    second = run_chain(x, Schedule.fixed(config), lut=lut.copy())
    assert np.array_equal(first.words, second.words)
    assert np.abs(first.dac_i).max() > 1000


def test_speed_of_long_runs():
    import time

    strobes = 100000
    x = [stimulus.random_samples(18, strobes), stimulus.random_samples(19, strobes)]
    config = ChainConfig(
        enable=True,
        carriers=(CarrierConfig(True, 3, 0x12345678, 15000), CarrierConfig(True, 1, 0xF0000000, 9000)),
        dpd=DpdConfig(bypass=False, branch_en=0xFF),
    )
    # CPU time of this process, so that a loaded machine does not count against the model
    start = time.process_time()
    run_chain(x, Schedule.fixed(config), lut=random_lut(np.random.default_rng(20)))
    assert time.process_time() - start < 20
