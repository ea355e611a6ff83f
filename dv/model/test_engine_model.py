"""Engine model against independent facts."""

import math

import numpy as np
import pytest

from mtp_model import align, engine

SIZE = 2048
FULL = engine.Layout(order=(5, 3, 2, 0, 2, 0, 0, 0), cross_d=(0, 1, 2, 3), cross_e=(1, 0, 3, 2))


@pytest.fixture(scope="module")
def nr_stream():
    reference = align.nr_reference(seed=21, length=SIZE + 1400, rms=10000.0)
    cap = align.unpack_capture(*align.capture_words(reference, SIZE, 12.25, gain=0.7, snr_db=30, seed=2))
    result = align.align(cap, 64, 500)
    assert result.cause == align.CAUSE_NONE
    return result.stream


def direct_phi(stream, layout, beat):
    """phi of every coefficient at one beat, from the definitions with Python ints."""
    def ua(s):
        return int(stream["u_i"][s]), int(stream["u_q"][s])

    def round15(value):
        return (value + (1 << 14)) >> 15

    def q(s, k):
        i, r = ua(s)
        mc = min(math.isqrt(i * i + r * r), 32767)
        value = 32768
        for _ in range(k):
            value = round15(value * mc)
        return value

    row = []
    for _, k, delay, envelope in layout.coefficients():
        i, r = ua(beat - delay)
        weight = q(beat - envelope, k)
        row.append(complex(round15(i * weight), round15(r * weight)))
    return row


def test_layout_example():
    entries = FULL.coefficients()
    assert FULL.size == 12 and len(entries) == 12
    assert entries[10][:2] == (4, 1) and entries[11][:2] == (4, 2)
    assert [e[1] for e in entries[:5]] == [0, 1, 2, 3, 4]


def test_gram_cycles_example():
    assert engine.gram_cycles_per_beat(24) == 22


def test_gram_equals_phi_h_phi(nr_stream):
    short = {name: values[:300] for name, values in nr_stream.items()}
    g = engine.gram(short, FULL)
    rows, ua, y = [], [], []
    for s in range(300):
        if short["term"][s]:
            rows.append(direct_phi(short, FULL, s))
            ua.append(complex(int(short["u_i"][s]), int(short["u_q"][s])))
            y.append(complex(int(short["y_i"][s]), int(short["y_q"][s])))
    phi = np.array(rows, dtype=object)
    a = phi.conj().T.dot(phi)
    u = phi.conj().T.dot(np.array(ua, dtype=object))
    yv = phi.conj().T.dot(np.array(y, dtype=object))
    assert np.all(g.a_re == np.vectorize(lambda z: int(z.real))(a))
    assert np.all(g.a_im == np.vectorize(lambda z: int(z.imag))(a))
    assert [int(z.real) for z in u] == g.u_re.tolist() and [int(z.imag) for z in u] == g.u_im.tolist()
    assert [int(z.real) for z in yv] == g.y_re.tolist() and [int(z.imag) for z in yv] == g.y_im.tolist()
    assert np.all(np.diag(g.a_im) == 0) and np.all(np.diag(g.a_re) >= 0)


def test_power_zero_is_the_sample(nr_stream):
    phi_i, phi_q = engine.basis(nr_stream, engine.Layout(order=(1, 1, 1, 1, 0, 0, 0, 0)))
    for branch in range(4):
        assert np.array_equal(phi_i[10:, branch], nr_stream["u_i"][10 - branch:len(phi_i) - branch])
        assert np.array_equal(phi_q[10:, branch], nr_stream["u_q"][10 - branch:len(phi_q) - branch])


def test_i2f_rounds_to_nearest_even():
    values = np.array([2**24 + 1, 2**24 + 3, -(2**24 + 1), 2**47 - 1, -(2**47), 3], dtype=np.int64)
    expected = [2**24, 2**24 + 4, -(2**24), 2**47, -(2**47), 3]
    assert [float(v) for v in engine.i2f(values)] == [float(e) for e in expected]


def test_normalization_puts_largest_part_in_one_to_two(nr_stream):
    g = engine.gram(nr_stream, FULL)
    norm = engine.normalize(g)
    parts = np.concatenate([norm.a.real.ravel(), norm.a.imag.ravel(), norm.u.real, norm.u.imag,
                            norm.y.real, norm.y.imag])
    assert 1.0 <= np.max(np.abs(parts)) < 2.0
    assert np.all(np.float32(norm.a.real) == norm.a.real)


def test_nr_passes_pivot_test(nr_stream):
    layout = engine.Layout(order=(3, 2, 2, 0, 1, 0, 0, 0), cross_d=(1, 0, 0, 0), cross_e=(0, 0, 0, 0))
    norm = engine.normalize(engine.gram(nr_stream, layout))
    column, pivots = engine.pivot_test(norm.a, 2.0**-17)
    assert column is None and min(pivots) > 2.0**-14


def test_single_tone_and_silence_fail_pivot_test():
    count = 600
    tone = align.quantize16(9000 * np.exp(2j * np.pi * 0.013 * np.arange(count)))
    silence = (np.zeros(count, dtype=np.int64), np.zeros(count, dtype=np.int64))
    layout = engine.Layout(order=(3, 2, 0, 0, 0, 0, 0, 0))
    for u_i, u_q in (tone, silence):
        stream = dict(u_i=u_i, u_q=u_q, y_i=u_i, y_q=u_q, term=np.arange(count) >= 3)
        column, pivots = engine.pivot_test(engine.normalize(engine.gram(stream, layout)).a, 2.0**-17)
        assert column is not None and not pivots[column] >= 2.0**-20


def test_cross_term_beside_memory_tap_zero(nr_stream):
    layout = engine.Layout(order=(3, 0, 0, 0, 2, 0, 0, 0), cross_d=(0, 0, 0, 0), cross_e=(1, 0, 0, 0))
    column, _ = engine.pivot_test(engine.normalize(engine.gram(nr_stream, layout)).a, 2.0**-20)
    assert column is None


def test_step_recovers_known_coefficients(nr_stream):
    # y = G (ua - phi c) makes U' - Y'/G = A' c, so the unregularized step is c
    rng = np.random.default_rng(8)
    layout = engine.Layout(order=(3, 2, 0, 0, 1, 0, 0, 0), cross_d=(2, 0, 0, 0), cross_e=(0, 0, 0, 0))
    phi_i, phi_q = engine.basis(nr_stream, layout)
    phi = phi_i + 1j * phi_q
    true = 0.02 * (rng.standard_normal(layout.size) + 1j * rng.standard_normal(layout.size))
    gain = 0.6 - 0.3j
    ua = nr_stream["u_i"] + 1j * nr_stream["u_q"]
    target = gain * (ua - phi @ true)
    stream = dict(nr_stream, y_i=np.round(target.real).astype(np.int64), y_q=np.round(target.imag).astype(np.int64))
    norm = engine.normalize(engine.gram(stream, layout))
    result = engine.step(norm, gain, 0.0)
    # the only error is the rounding of y to integers, about 0.5 LSB against a 6000 RMS signal
    assert np.max(np.abs(result.delta - true)) < 1e-3


def test_nmse_of_a_clean_gain():
    rng = np.random.default_rng(9)
    count = 2000
    u = 6000 * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    gain = 0.5 + 0.25j
    noise = 60 * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    y = gain * u + noise
    syu = np.sum(y * np.conj(u))
    result = engine.nmse_task(int(syu.real), int(syu.imag), int(np.sum(abs(u) ** 2)), int(np.sum(abs(y) ** 2)),
                              count, np.mean(np.abs(noise) ** 2))
    assert abs(result.gain - gain) < 1e-3
    assert result.nmse < 1e-3
    assert 0 < result.sigma < 1e-2
