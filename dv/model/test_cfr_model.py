"""Checks of the CFR model against a plain per-sample transcription and hand-worked cases."""

import math

import numpy as np
import pytest

from mtp_model import CfrConfig, ChainConfig, CarrierConfig, Schedule, cfr, run_chain, stimulus


# Plain transcription, one sample at a time with Python integers

def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-32768, min(32767, value))


def reference_stage(x, enabled, threshold, win_half, bank, pulses):
    count = len(x)
    power = [i * i + q * q for i, q in x]

    def p(m):
        return power[m] if 0 <= m < count else 0

    acc = [[0, 0] for _ in range(count)]
    last = [None] * 8
    misses = 0
    for n in range(count):
        t = threshold[n]
        h = win_half[n]
        if not enabled[n] or power[n] <= t * t:
            continue
        if any(power[n] <= p(m) for m in range(n - h, n)) or any(power[n] < p(m) for m in range(n + 1, n + h + 1)):
            continue
        free = [g for g in range(8) if last[g] is None or last[g] + 127 < n - 127]
        if not free:
            misses += 1
            continue
        last[free[0]] = n
        m = math.isqrt(power[n])
        r = (1 << 31) // m
        a = 32768 - ((t * r) >> 16)
        c_i, c_q = rnd(x[n][0] * a, 15), rnd(x[n][1] * a, 15)
        for tap in range(255):
            target = n - 127 + tap
            if 0 <= target < count:
                p_i, p_q = pulses[bank[n]][tap]
                acc[target][0] += rnd(c_i * p_i - c_q * p_q, 15)
                acc[target][1] += rnd(c_i * p_q + c_q * p_i, 15)
    y = [(sat16(x[n][0] - acc[n][0]), sat16(x[n][1] - acc[n][1])) for n in range(count)]
    return y, misses


def reference_clip(x, enabled, threshold):
    out, events = [], 0
    for n, (i, q) in enumerate(x):
        m = math.isqrt(i * i + q * q)
        if enabled[n] and m > threshold[n]:
            a = (threshold[n] * ((1 << 31) // m)) >> 16
            out.append((rnd(i * a, 15), rnd(q * a, 15)))
            events += 1
        else:
            out.append((i, q))
    return out, events


def reference_cfr(s_i, s_q, settings, pulses):
    x = [(int(i), int(q)) for i, q in zip(s_i, s_q)]
    pulses = [[(int(t[0]), int(t[1])) for t in bank] for bank in cfr.pulse_array(pulses)]
    misses = []
    for stage in range(3):
        enabled = [int(s) > stage for s in settings.stages]
        x, missed = reference_stage(
            x, enabled, [int(v) for v in settings.thresholds[stage]], [int(v) for v in settings.win_half[stage]],
            [int(v) for v in settings.pulse_bank], pulses,
        )
        misses.append(missed)
    x, clips = reference_clip(x, [bool(v) for v in settings.clip_enable], [int(v) for v in settings.clip_threshold])
    return np.array([v[0] for v in x]), np.array([v[1] for v in x]), misses, clips


def random_pulses(rng, spread=32767):
    return rng.integers(-spread, spread + 1, size=(2, 255, 2))


def bursty(rng, count, amplitude):
    """Random samples with occasional bursts near full scale, so peaks crowd the generators."""
    i = rng.integers(-amplitude, amplitude + 1, size=count)
    q = rng.integers(-amplitude, amplitude + 1, size=count)
    for start in rng.integers(0, count, size=count // 200):
        span = slice(start, start + int(rng.integers(5, 60)))
        i[span] = rng.integers(-32768, 32768, size=len(i[span]))
        q[span] = rng.integers(-32768, 32768, size=len(q[span]))
    return i, q


def schedule_settings(rng, count, commits):
    """Settings of a random commit schedule over count composite samples."""
    entries = [(0, random_cfr_chain(rng))]
    strobes = sorted(rng.choice(np.arange(1, count // 3), size=commits, replace=False))
    entries += [(int(k), random_cfr_chain(rng)) for k in strobes]
    return cfr.CfrSettings.from_schedule(Schedule(entries), count)


def random_cfr_chain(rng):
    return ChainConfig(
        enable=True,
        cfr=CfrConfig(
            stages=int(rng.integers(0, 4)),
            thresholds=tuple(int(v) for v in rng.integers(0, 30000, size=3)),
            win_half=tuple(int(v) for v in rng.integers(0, 8, size=3)),
            clip_enable=bool(rng.integers(0, 2)),
            clip_threshold=int(rng.integers(0, 40000)),
            pulse_bank=int(rng.integers(0, 2)),
        ),
    )


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_matches_transcription_with_commits(seed):
    rng = np.random.default_rng(seed)
    count = 3000
    s_i, s_q = bursty(rng, count, int(rng.integers(2000, 20000)))
    settings = schedule_settings(rng, count, commits=4)
    pulses = random_pulses(rng, spread=int(rng.choice([4000, 32767])))
    model = cfr.run_cfr(s_i, s_q, settings, pulses)
    ref_i, ref_q, misses, clips = reference_cfr(s_i, s_q, settings, pulses)
    assert np.array_equal(model.y_i, ref_i)
    assert np.array_equal(model.y_q, ref_q)
    assert model.miss_counts == misses
    assert model.clip_count == clips


def test_transcription_sees_misses_and_saturation():
    """The random cases above must exercise misses, clips and output saturation."""
    rng = np.random.default_rng(9)
    count = 3000
    s_i, s_q = bursty(rng, count, 12000)
    config = CfrConfig(stages=3, thresholds=(8000, 8000, 8000), win_half=(1, 0, 3), clip_enable=True,
                       clip_threshold=9000, pulse_bank=1)
    settings = cfr.CfrSettings.constant(count, config)
    pulses = random_pulses(rng)
    model = cfr.run_cfr(s_i, s_q, settings, pulses)
    ref_i, ref_q, misses, clips = reference_cfr(s_i, s_q, settings, pulses)
    assert np.array_equal(model.y_i, ref_i) and np.array_equal(model.y_q, ref_q)
    assert model.miss_counts == misses and min(misses) > 0
    assert clips > 0
    assert any(stage.sat.any() for stage in model.stages)


def delta_pulse():
    pulse = np.zeros((2, 255, 2), dtype=np.int64)
    pulse[:, 127, 0] = 32767
    return pulse


def single_stage(threshold, win_half=0):
    return CfrConfig(stages=1, thresholds=(threshold, 0, 0), win_half=(win_half, 0, 0))


def test_isolated_peak_is_cut_to_threshold():
    x_i = np.zeros(600, dtype=np.int64)
    x_q = np.zeros(600, dtype=np.int64)
    x_i[300], x_q[300] = 12000, -9000  # magnitude 15000
    settings = cfr.CfrSettings.constant(600, single_stage(10000))
    out = cfr.run_cfr(x_i, x_q, settings, delta_pulse())
    # a = 32768 - (10000 * floor(2^31 / 15000)) >> 16 = 10923, c = round(x * a, 15)
    a = 32768 - ((10000 * ((1 << 31) // 15000)) >> 16)
    assert a == 10923
    c_i, c_q = rnd(12000 * a, 15), rnd(-9000 * a, 15)
    g_i = rnd(c_i * 32767, 15)
    g_q = rnd(c_q * 32767, 15)
    assert (out.y_i[300], out.y_q[300]) == (12000 - g_i, -9000 - g_q)
    assert abs(math.hypot(out.y_i[300], out.y_q[300]) - 10000) < 2
    assert np.count_nonzero(out.y_i) == 1 and out.miss_counts == [0, 0, 0]


def test_threshold_is_strict():
    x_i = np.zeros(300, dtype=np.int64)
    x_q = np.zeros(300, dtype=np.int64)
    x_i[100] = 5000
    settings = cfr.CfrSettings.constant(300, single_stage(5000))
    assert cfr.run_cfr(x_i, x_q, settings, delta_pulse()).stages[0].peaks.size == 0
    settings = cfr.CfrSettings.constant(300, single_stage(4999))
    assert cfr.run_cfr(x_i, x_q, settings, delta_pulse()).stages[0].peaks.tolist() == [100]


def test_window_and_tie_rule():
    p = np.zeros(40, dtype=np.int64)
    p[10], p[11] = 100, 100  # equal neighbours, the earlier one wins
    p[20], p[23] = 50, 60  # 20 loses to 23 when the window reaches it
    p[30] = 70  # beats 23 once the window reaches seven
    enabled = np.ones(40, dtype=bool)
    threshold = np.zeros(40, dtype=np.int64)
    for h, expected in ((0, [10, 11, 20, 23, 30]), (1, [10, 20, 23, 30]), (3, [10, 23, 30]), (7, [10, 30])):
        peaks = np.flatnonzero(cfr.find_peaks(p, threshold, np.full(40, h), enabled))
        assert peaks.tolist() == expected, h


def test_samples_before_reset_are_zero():
    p = np.array([9, 10, 0, 0], dtype=np.int64)
    peaks = cfr.find_peaks(p, np.zeros(4, dtype=np.int64), np.full(4, 7), np.ones(4, dtype=bool))
    assert np.flatnonzero(peaks).tolist() == [1]


def test_generator_allocation_and_free_rule():
    # Nine peaks 20 samples apart: the ninth finds every generator busy.
    peaks = np.array([100 + 20 * k for k in range(9)] + [100 + 255, 100 + 254 + 20])
    chosen = cfr.allocate(peaks)
    assert chosen[:8].tolist() == list(range(8))
    assert chosen[8] == -1
    # Generator 0 is free 255 samples after its peak, generator 1 is not free 254 after its own.
    assert chosen[9] == 0
    assert chosen[10] == -1


def test_disabled_stages_pass_through():
    rng = np.random.default_rng(5)
    s_i, s_q = bursty(rng, 2000, 15000)
    config = CfrConfig(stages=0, thresholds=(100, 100, 100), win_half=(2, 2, 2), clip_enable=False,
                       clip_threshold=100)
    out = cfr.run_cfr(s_i, s_q, cfr.CfrSettings.constant(2000, config), random_pulses(rng))
    assert np.array_equal(out.y_i, s_i) and np.array_equal(out.y_q, s_q)
    assert out.miss_counts == [0, 0, 0] and out.clip_count == 0


def test_clipper_worked_values():
    x_i = np.array([3000, 30000, -32768, 0, 100], dtype=np.int64)
    x_q = np.array([-4000, 30000, -32768, 0, 0], dtype=np.int64)
    threshold = np.array([5000, 20000, 20000, 0, 0], dtype=np.int64)
    y_i, y_q, event = cfr.clip(x_i, x_q, np.ones(5, dtype=bool), threshold)
    assert event.tolist() == [False, True, True, False, True]
    assert (y_i[0], y_q[0]) == (3000, -4000)
    # m = 42426, a = (20000 * 50617) >> 16 = 15447
    a = (20000 * ((1 << 31) // 42426)) >> 16
    assert a == 15447 and (y_i[1], y_q[1]) == (rnd(30000 * a, 15), rnd(30000 * a, 15))
    assert (y_i[4], y_q[4]) == (0, 0)
    assert np.all(np.hypot(y_i, y_q) <= threshold + 1)


def test_bank_follows_the_peak_across_a_commit():
    """A pulse that straddles a commit keeps the bank of its peak."""
    count = 900
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    x_i[298] = 20000
    pulses = np.zeros((2, 255, 2), dtype=np.int64)
    pulses[0, :, 0] = 1000
    pulses[1, :, 0] = -1000
    first = ChainConfig(cfr=CfrConfig(stages=1, thresholds=(10000, 0, 0), pulse_bank=0))
    second = ChainConfig(cfr=CfrConfig(stages=1, thresholds=(10000, 0, 0), pulse_bank=1))
    settings = cfr.CfrSettings.from_schedule(Schedule([(0, first), (100, second)]), count)
    out = cfr.run_cfr(x_i, x_q, settings, pulses)
    # Every tap of the peak at 298 (bank 0) lands on samples 171 to 425, across n = 300.
    cancel = x_i - out.y_i
    assert np.all(cancel[171:426] == cancel[172]) and cancel[172] > 0


def test_pulse_table_layout():
    rng = np.random.default_rng(3)
    pulse = rng.integers(-32768, 32768, size=255) + 1j * rng.integers(-32768, 32768, size=255)
    rows = cfr.pulse_rows(pulse)
    table = np.frombuffer(cfr.pulse_table_bytes(pulse), dtype="<u4")
    assert len(rows) == 32 and len(table) == 256 and table[255] == 0
    for tap in (0, 7, 8, 127, 254):
        word = (rows[tap // 8] >> (32 * (tap % 8))) & 0xFFFFFFFF
        assert word == table[tap]
        assert word & 0xFFFF == int(pulse[tap].real) & 0xFFFF
        assert word >> 16 == int(pulse[tap].imag) & 0xFFFF
    # A beat is four taps, the low half of a row first.
    beat = int.from_bytes(cfr.pulse_table_bytes(pulse)[16:32], "little")
    assert beat == (rows[0] >> 128)


def test_pulse_design_fits_the_layout():
    layout = [(-50e6, 98.28e6, 1.0), (60e6, 38.16e6, 1.0)]
    pulse = cfr.design_pulse(layout)
    assert len(pulse) == 255 and pulse[127] == 32767
    spectrum = np.abs(np.fft.fftshift(np.fft.fft(pulse, 4096))) ** 2
    freq = np.fft.fftshift(np.fft.fftfreq(4096, 1 / cfr.COMPOSITE_RATE))
    inside = np.zeros(4096, dtype=bool)
    for offset, bandwidth, _ in layout:
        inside |= np.abs(freq - offset) <= bandwidth / 2 + 3e6
    assert spectrum[inside].sum() / spectrum.sum() > 0.99


def test_chain_with_cfr_off_equals_transmit_model():
    carriers = [stimulus.random_samples(1, 800), stimulus.random_samples(2, 800)]
    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 1, stimulus.fcw_for(-40e6)),
                                                CarrierConfig(True, 2, stimulus.fcw_for(50e6))))
    schedule = Schedule.fixed(config)
    plain = run_chain(carriers, schedule)
    with_cfr = cfr.run_chain_cfr(carriers, schedule, np.zeros((2, 255, 2)))
    assert np.array_equal(plain.dac_i, with_cfr.chain.dac_i)
    assert np.array_equal(plain.dac_q, with_cfr.chain.dac_q)


def test_chain_with_cfr_reduces_peaks():
    carriers = [stimulus.random_samples(1, 3000, 3000), stimulus.random_samples(2, 3000, 3000)]
    config = ChainConfig(enable=True, carriers=(CarrierConfig(True, 1, stimulus.fcw_for(-40e6)),
                                                CarrierConfig(True, 1, stimulus.fcw_for(50e6))),
                         cfr=CfrConfig(stages=3, thresholds=(6000, 6000, 6000), win_half=(3, 3, 3)))
    pulse = cfr.design_pulse([(-40e6, 38.16e6, 1.0), (50e6, 38.16e6, 1.0)])
    result = cfr.run_chain_cfr(carriers, Schedule.fixed(config), np.stack([pulse, pulse]))
    before = np.abs(result.chain.s_i + 1j * result.chain.s_q).max()
    after = np.abs(result.cfr.y_i + 1j * result.cfr.y_q).max()
    assert after < before
    assert len(result.cfr.stages[0].peaks) > 0


def test_rewritten_bank_applies_from_its_version():
    """Peaks read the bank contents of their own version when a bank is rewritten mid-run."""
    count = 1200
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    x_i[[300, 900]] = 20000
    first = np.zeros((2, 255, 2), dtype=np.int64)
    second = np.zeros((2, 255, 2), dtype=np.int64)
    first[0, 127, 0] = 32767
    second[0, 127, 0] = 16384
    settings = cfr.CfrSettings.constant(count, single_stage(10000))
    version = (np.arange(count) >= 600).astype(np.int64)
    out = cfr.run_cfr(x_i, x_q, settings, [first, second], version)
    both_first = cfr.run_cfr(x_i, x_q, settings, first)
    assert out.y_i[300] == both_first.y_i[300]
    assert out.y_i[900] > both_first.y_i[900]
