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
    freq, power = signal.periodogram(out, fs=WIDE_RATE_MHZ, window="blackmanharris", return_onesided=False)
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
    """Constant carriers at about +150 and -150 MHz; the largest spur from SciPy's periodogram."""
    count = 4096
    fcws = [0x3415D3A1, 0xCBEA5F17]
    carriers = [CarrierConfig(True, 3, fcw, UNITY_GAIN // 2) for fcw in fcws]
    level = np.full(count, 12000 + 0j)
    result = wide.run_wide_chain([level, level], Schedule.fixed(wide_chain(*carriers)))
    samples = (result.s_i + 1j * result.s_q)[6 * 64:6 * 64 + 16384]
    freq, power = signal.periodogram(samples, fs=WIDE_RATE_MHZ, window="blackmanharris", return_onesided=False)
    keep = np.ones(len(freq), dtype=bool)
    tones = []
    for fcw in fcws:
        signed = fcw - (1 << 32) if fcw & (1 << 31) else fcw
        centre = signed / 2**32 * WIDE_RATE_MHZ
        lobe = np.abs(freq - centre) < 0.5
        tones.append(power[lobe].max())
        keep &= ~lobe
    worst = 10 * np.log10(power[keep].max() / min(tones))
    assert worst <= -80.0, worst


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
