"""Alignment model against independent facts."""

import math

import numpy as np
import pytest
from scipy.interpolate import lagrange

from mtp_model import align

SIZE = 2048


@pytest.fixture(scope="module")
def reference():
    return align.nr_reference(seed=11, length=SIZE + 1400)


def test_lg_examples():
    assert align.lg(0) == 0
    assert align.lg(1) == 0
    assert align.lg(3) == 384
    assert align.lg(1024) == 2560


def test_lg_against_frexp():
    rng = np.random.default_rng(5)
    values = [int(v) for v in rng.integers(1, 2**62, size=2000)] + [2**70 + 12345, 7, 255, 256, 511]
    for value in values:
        mantissa, exponent = math.frexp(value)
        whole = exponent - 1
        # eight bits below the leading one, truncated, from the exact integer
        fraction = ((value - (1 << whole)) << 8) >> whole
        assert align.lg(value) == 256 * whole + fraction
        assert abs(align.lg(value) / 256 - math.log2(value)) < 0.09


def test_lag_power_beyond_63_bits():
    big = [(1 << 47) - 1, -(1 << 47)]
    powers = align.lag_power(big, big)
    assert powers[1] == 2 * (1 << 33) ** 2
    assert sum(powers * 512) > 2**63


def test_farrow_identity_at_phase_zero():
    rng = np.random.default_rng(1)
    rail = rng.integers(-32768, 32768, size=300)
    assert np.array_equal(align.farrow_rail(rail, 0, 1, 290), rail[1:291])


def test_farrow_matches_lagrange_design():
    rng = np.random.default_rng(2)
    rail = rng.integers(-20000, 20001, size=64)
    nodes = np.array([-1.0, 0.0, 1.0, 2.0])
    for phase in range(-32, 32):
        seen = align.farrow_rail(rail, phase, 1, 60)
        x = -phase / 64
        for n in range(1, 61):
            poly = lagrange(nodes, rail[n - 1:n + 3].astype(float))
            expected = np.clip(poly(x), -32768, 32767)
            # four roundings of at most half an LSB each, amplified by |t/64| <= 1/2
            assert abs(seen[n - 1] - expected) <= 2.0, (phase, n, seen[n - 1], expected)


def test_farrow_delays_a_sinusoid():
    frequency = 0.03
    amplitude = 20000.0
    n = np.arange(400)
    wave = amplitude * np.exp(2j * np.pi * frequency * n)
    i, q = align.quantize16(wave)
    for phase in range(-32, 32):
        seen = align.farrow_rail(i, phase, 1, 390) + 1j * align.farrow_rail(q, phase, 1, 390)
        truth = amplitude * np.exp(2j * np.pi * frequency * (n[1:391] - phase / 64))
        # cubic Lagrange error at 0.03 cycles per sample is below 1e-4 of full scale
        assert np.max(np.abs(seen - truth)) < 4.0


def test_integer_delays_found(reference):
    for delay in [0, 1, 17, 137, 255, 400, 511]:
        cap = align.unpack_capture(*align.capture_words(reference, SIZE, float(delay), gain=0.6j))
        result = align.align(cap, 512, 1000)
        assert result.cause == align.CAUSE_NONE
        assert (result.lag, result.lag_end) == (delay, delay)
        assert abs(result.phase) <= 1


def test_fractional_delays_found(reference):
    rng = np.random.default_rng(3)
    for trial in range(12):
        delay = float(rng.uniform(0.5, 500))
        gain = 0.8 * np.exp(2j * np.pi * rng.uniform())
        cap = align.unpack_capture(*align.capture_words(reference, SIZE, delay, gain=gain, snr_db=30, seed=trial))
        result = align.align(cap, 512, 1000)
        assert result.cause == align.CAUSE_NONE
        assert abs(result.lag + result.phase / 64 - delay) <= 3 / 64, (delay, result)


def test_sharp_peak_confidence_near_lg_range():
    rng = np.random.default_rng(4)
    white = 6000 * (rng.standard_normal(SIZE + 1400) + 1j * rng.standard_normal(SIZE + 1400))
    cap = align.unpack_capture(*align.capture_words(white, SIZE, 40.0))
    result = align.align(cap, 512, 0)
    assert result.lag == 40
    # a white floor of R - 1 lags, each about 1/1024 of the peak, costs about half a bit
    assert align.lg(512) - 256 < result.conf <= align.lg(512)


def test_noise_and_flatline_rejected(reference):
    rng = np.random.default_rng(6)
    noise = 3000 * (rng.standard_normal(SIZE) + 1j * rng.standard_normal(SIZE))
    flat = np.full(SIZE, 1200 - 800j)
    for feedback in (noise, flat):
        cap = align.unpack_capture(*align.capture_words(reference, SIZE, 0, feedback=feedback))
        result = align.align(cap, 512, 1000)
        assert result.cause == align.CAUSE_CONFIDENCE
        assert result.conf < 1000


def test_delay_step_rejected(reference):
    for first, later in [(100, 140), (200, 300), (0, 12), (511, 400), (60, 63)]:
        cap = align.unpack_capture(*align.capture_words(reference, SIZE, float(first), step=(1200, float(later))))
        result = align.align(cap, 512, 1000)
        assert result.cause == align.CAUSE_DELAY_STEP
        assert (result.lag, result.lag_end) == (first, later)
        assert result.count == 0 and result.phase == 0


def test_end_window_skips_terms_past_the_capture():
    # feedback that is the reference itself: a full window at lag 0, fewer terms at larger lags
    rng = np.random.default_rng(12)
    white = 6000 * (rng.standard_normal(SIZE + 1400) + 1j * rng.standard_normal(SIZE + 1400))
    cap = align.unpack_capture(*align.capture_words(white, SIZE, 0.0, margin=0))
    re, _ = align.correlate_window(cap, SIZE - 1028, 512)
    direct = [sum(int(cap.y_i[n + lag]) * int(cap.u_i[n]) + int(cap.y_q[n + lag]) * int(cap.u_q[n])
                  for n in range(SIZE - 1028, SIZE - 4) if n + lag < SIZE and not cap.marked[n + lag])
              for lag in (0, 3, 300, 511)]
    assert [int(re[lag]) for lag in (0, 3, 300, 511)] == direct


def test_lag_range_above_512_taken_as_512(reference):
    cap = align.unpack_capture(*align.capture_words(reference, SIZE, 77.0, snr_db=30))
    wide, full = align.align(cap, 1023, 1000), align.align(cap, 512, 1000)
    assert (wide.lag, wide.conf, wide.conf_end, wide.phase, wide.syu_re) == (full.lag, full.conf, full.conf_end,
                                                                              full.phase, full.syu_re)


def test_final_sums_against_direct_sums(reference):
    rng = np.random.default_rng(7)
    dropped = rng.choice(SIZE, 40, replace=False)
    saturated = rng.choice(SIZE, 40, replace=False)
    cap = align.unpack_capture(*align.capture_words(reference, SIZE, 33.4, gain=1.5, snr_db=30,
                                                    dropped=dropped, saturated=saturated))
    result = align.align(cap, 64, 500)
    assert result.cause == align.CAUSE_NONE
    lag = result.lag
    stream = result.stream
    syu = suu = syy = 0
    count = 0
    for k, n in enumerate(range(1, SIZE - 3 - lag)):
        marked = n + lag in set(dropped.tolist()) | set(saturated.tolist())
        assert bool(stream["term"][k]) == (n >= 4 and not marked)
        if not stream["term"][k]:
            continue
        ua = complex(int(stream["u_i"][k]), int(stream["u_q"][k]))
        y = complex(int(cap.y_i[n + lag]), int(cap.y_q[n + lag]))
        syu += y * ua.conjugate()
        suu += abs(ua) ** 2
        syy += abs(y) ** 2
        count += 1
    assert (result.syu_re, result.syu_im) == (int(syu.real), int(syu.imag))
    assert (result.suu, result.syy, result.count) == (round(suu), round(syy), count)
    assert len(stream["term"]) == SIZE - 4 - lag


def test_neighbouring_lags_are_one_delay(reference):
    # a constant delay of about half a sample may peak on neighbouring lags in the two windows
    cap = align.unpack_capture(*align.capture_words(reference, SIZE, 40.0, step=(1200, 41.0)))
    result = align.align(cap, 64, 500)
    assert abs(result.lag_end - result.lag) <= 1
    assert result.cause == align.CAUSE_NONE


def test_fine_search_takes_the_largest_normalized_score(reference):
    from fractions import Fraction

    rng = np.random.default_rng(8)
    for trial in range(4):
        delay = 37 + float(rng.uniform(0, 1))
        cap = align.unpack_capture(*align.capture_words(reference, SIZE, delay, gain=0.7, snr_db=30, seed=trial))
        lag = align.coarse_search(cap, align.START_FIRST, 64)[0]

        def score(phase):
            power, energy = align.fine_sums(cap, lag, phase)
            return Fraction(power, energy) if energy else Fraction(0)

        first = [-32 + 4 * k for k in range(16)]
        coarse = max(first, key=lambda p: (score(p), -p))
        second = [p for p in range(coarse - 8, coarse + 8) if -32 <= p <= 31]
        assert align.fine_search(cap, lag) == max(second, key=lambda p: (score(p), -p))


def test_fine_score_ties_and_zero_energy():
    assert align.best_score([(4, 2), (6, 3), (2, 1)]) == 0
    assert align.best_score([(0, 0), (0, 5), (1, 10)]) == 2
    assert align.best_score([(0, 0), (0, 0)]) == 0
    assert align.best_score([(3, 1), (9, 0)]) == 0
