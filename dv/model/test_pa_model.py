"""Checks of the PA model and the ACLR figure used by the closed-loop tests."""

import numpy as np
from mtp_model import pa

CARRIERS = ((-45e6, 3), (60e6, 1))
DRIVE_RMS = 5450.0
DRIVE_PEAK = 13800.0


def band_noise(rng, count, carriers=CARRIERS, rms=DRIVE_RMS):
    """Two band-limited periodic noise carriers at the RMS of the CFR output in the closed-loop tests."""
    frequencies = np.fft.fftfreq(count, 1 / pa.DAC_RATE)
    spectrum = np.zeros(count, dtype=complex)
    for offset, bw_class in carriers:
        inside = np.abs(frequencies - offset) <= pa.OCCUPIED_HZ[bw_class] / 2
        spectrum[inside] = rng.standard_normal(inside.sum()) + 1j * rng.standard_normal(inside.sum())
    total = np.fft.ifft(spectrum)
    return total * rms / np.sqrt(np.mean(np.abs(total) ** 2))


def test_blocks_match_one_piece():
    rng = np.random.default_rng(1)
    x = band_noise(rng, 4096)
    whole = pa.apply(x / pa.INPUT_SCALE)
    model = pa.PaModel()
    pieces = np.concatenate([model.run(x[start : start + 256]) for start in range(0, 4096, 256)])
    assert np.allclose(pieces, whole, rtol=0, atol=1e-12)


def test_small_signal_gain():
    x = np.full(64, 1.0 + 0j)
    y = pa.apply(x / pa.INPUT_SCALE)
    assert abs(y[-1] * pa.INPUT_SCALE - pa.COEFFICIENTS[:, 0].sum()) < 1e-6


def test_compression_at_the_drive_peak():
    amplitude = DRIVE_PEAK / pa.INPUT_SCALE
    y = pa.apply(np.full(16, amplitude + 0j))[-1]
    linear = pa.COEFFICIENTS[:, 0].sum() * amplitude
    compression = 20 * np.log10(abs(linear) / abs(y))
    assert 0.8 < compression < 3.0, compression


def test_aclr_of_tones():
    # A tone in the channel band and one 40 dB lower in the adjacent band of each side
    count = 1 << 15
    n = np.arange(count)
    channel = [np.exp(2j * np.pi * f / pa.DAC_RATE * n) for f in (-45e6 + 1.1e6, 60e6 - 2.3e6)]
    leak = [1e-2 * np.exp(2j * np.pi * f / pa.DAC_RATE * n) for f in (-150e6, 110e6)]
    low, sides = pa.aclr_db(sum(channel) + sum(leak), CARRIERS)
    assert np.allclose(sides, [40.0, 40.0], atol=0.05), sides
    assert low == min(sides)


def test_uncorrected_aclr_at_the_test_drive():
    rng = np.random.default_rng(2)
    x = band_noise(rng, 1 << 16)
    clean, _ = pa.aclr_db(x, CARRIERS)
    distorted, _ = pa.aclr_db(pa.apply(x / pa.INPUT_SCALE), CARRIERS)
    assert clean > 60, clean
    assert 30 <= distorted <= 36, distorted


def test_feedback_scaling_and_saturation():
    y = np.array([0.5 + 0.25j, 2.0 - 2.0j, -1e-5 + 0j])
    i, q = pa.to_feedback(y)
    assert list(i) == [4096, 8191, 0] and list(q) == [2048, -8192, 0]


def test_nmse_of_a_scaled_copy():
    rng = np.random.default_rng(3)
    x = rng.standard_normal(1000) + 1j * rng.standard_normal(1000)
    noise = 1e-3 * (rng.standard_normal(1000) + 1j * rng.standard_normal(1000))
    value = pa.nmse_db(x, (0.7 - 0.2j) * (x + noise))
    assert abs(value + 60) < 0.5, value


def test_model_loop_reaches_the_target():
    """Three cycles of the specified adaptation through the models alone reach 45 dBc.

    The reference is periodic band noise at a backed-off drive, the capture is 2,048 samples
    with the feedback 300.25 samples late, and each cycle runs the alignment, the engine's exact
    Gram with its float64 step, and the coefficient manager's damped update and conversion.
    """
    from mtp_model import align, coef, engine, transmit

    rng = np.random.default_rng(5)
    orders = (4, 2, 2, 0, 0, 0, 0, 0)
    count = 1 << 16
    z = band_noise(rng, count, rms=4500.0)
    z_i = np.round(z.real).astype(np.int64)
    z_q = np.round(z.imag).astype(np.int64)
    delays = np.stack([np.full(count, min(b, 3)) for b in range(8)])
    coefs = coef.identity_set()
    figures = []
    for cycle in range(4):
        lut = np.zeros((2, 8, 64, 2), dtype=np.int64)
        lut[0] = coef.lut_from_coefs(coefs, orders)
        x_i, x_q, _ = transmit.predistort(z_i, z_q, np.zeros(count, dtype=np.int64), np.full(count, 7), delays,
                                          delays, np.zeros(count, dtype=bool), lut)
        y = pa.apply((x_i + 1j * x_q) / pa.INPUT_SCALE)
        figures.append(pa.aclr_db(y, CARRIERS)[0])
        if cycle == 3:
            break

        # Capture words, the feedback late by a fractional delay
        start = 5000 + 4096 * cycle
        late = align.fractional_delay(y, 300.25)
        code_i, code_q = pa.to_feedback(late[start : start + 2048])
        ref = (z_i[start : start + 2048] & 0xFFFF) | ((z_q[start : start + 2048] & 0xFFFF) << 16)
        fb = ((code_i << 2) & 0xFFFF) | (((code_q << 2) & 0xFFFF) << 16)
        result = align.align(align.unpack_capture(ref, fb), 512, 1024)
        assert result.cause == 0 and result.lag == 300
        task = engine.nmse_task(result.syu_re, result.syu_im, result.suu, result.syy, result.count, 0.0)
        norm = engine.normalize(engine.gram(result.stream, engine.Layout(order=orders)))
        failed, _ = engine.pivot_test(norm.a, 2.0**-24)
        assert failed is None
        delta = engine.step(norm, task.gain, 2.0**-20).delta
        coefs = coef.damped_update(coefs, np.stack([delta.real, delta.imag], axis=1), 128, sum(orders))
    assert figures[0] < 40, figures
    assert figures[3] >= 45, figures


def test_nmse_with_a_fractional_delay():
    rng = np.random.default_rng(4)
    x = band_noise(rng, 1 << 15)
    frequency = np.fft.fftfreq(len(x))
    moved = np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * frequency * 0.3))
    assert pa.nmse_delay_db(x, 0.9 * moved, step=0.1) < -60
    assert pa.nmse_db(x, moved) > -25


def nmse_delay_plain(reference, output, span=2.0, step=1 / 64):
    """The delay search written as one nmse_db call per delay, to hold the fast form to."""
    reference = np.asarray(reference, dtype=complex)
    size = len(reference)
    spectrum = np.fft.fft(reference)
    frequency = np.fft.fftfreq(size)
    edge = 256
    best = np.inf
    for delay in np.arange(-span, span + step / 2, step):
        moved = np.fft.ifft(spectrum * np.exp(-2j * np.pi * frequency * delay))
        best = min(best, pa.nmse_db(moved[edge : size - edge], np.asarray(output)[edge : size - edge]))
    return best


def test_nmse_delay_matches_plain_search():
    # 17928 samples is the length the closed-loop tests pass, an awkward FFT size.
    rng = np.random.default_rng(6)
    for count, span in ((4096, 2.0), (17928, 0.25)):
        x = band_noise(rng, count)
        y = pa.apply(x / pa.INPUT_SCALE)
        noisy = y + 1e-3 * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        for output in (y, noisy, np.round(y.real * 8192)):
            fast = pa.nmse_delay_db(x, output, span=span)
            assert np.array_equal(fast, nmse_delay_plain(x, output, span=span)), (count, fast)
