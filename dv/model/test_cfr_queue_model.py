"""Pulse length, peak queue and the wide CFR against clock-by-clock transcriptions and a direct convolution."""

import math

import numpy as np
import pytest

from mtp_model import cfr, cfr_wide

DEPTH = 16


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-32768, min(32767, value))


def span(length):
    return 8 * ((127 - length) >> 3), min(8 * ((127 + length) >> 3) + 7, 254)


def scale_of(x, t):
    m = math.isqrt(x[0] * x[0] + x[1] * x[1])
    a = 32768 - ((t * ((1 << 31) // m)) >> 16)
    return rnd(x[0] * a, 15), rnd(x[1] * a, 15)


def queue_clocks(decisions, horizon):
    """Steps 1 and 2 of the peak queue, one clock at a time.

    decisions: {clock: peak} with peak a dict holding 'due', 'first' and 'last'. Returns the
    generator of each peak (or None) and the clocks of the misses.
    """
    queue = []
    busy = [None] * 8
    busy_due = [None] * 8
    misses = []
    for t in range(horizon):
        leaving = bool(queue) and queue[0]["due"] <= t
        if t in decisions:
            peak = decisions[t]
            peak["generator"] = None
            if len(queue) == DEPTH and not leaving:
                misses.append(t)
            else:
                queue.append(peak)
        if queue and queue[0]["due"] <= t:
            head = queue.pop(0)
            if head["due"] < t:
                misses.append(t)
                continue
            free = [g for g in range(8) if busy[g] is None or (busy[g] < head["first"] and busy_due[g] + 23 <= t)]
            if not free:
                misses.append(t)
                continue
            head["generator"] = free[0]
            busy[free[0]] = head["last"]
            busy_due[free[0]] = t
    return misses


def is_peak(power, w, threshold, half):
    def p(v):
        return power[v] if 0 <= v < len(power) else 0

    if power[w] <= threshold * threshold:
        return False
    return all(power[w] > p(v) for v in range(w - half, w)) and all(power[w] >= p(v) for v in range(w + 1, w + half + 1))


# Normal stage, one sample per clock

def reference_stage(x, threshold, win_half, length, bank, pulses):
    """Plain transcription of a normal stage with per-sample settings (all stages enabled)."""
    count = len(x)
    power = [i * i + q * q for i, q in x]
    decisions = {}
    for n in range(count):
        if not is_peak(power, n, threshold[n], win_half[n]):
            continue
        first, last = span(length[n])
        decisions[n + 32] = {"n": n, "due": n + 32 + first, "first": n - 127 + first, "last": n - 127 + last,
                             "length": length[n], "bank": bank[n]}
    misses = queue_clocks(decisions, count + 400)
    acc = [[0, 0] for _ in range(count)]
    for peak in decisions.values():
        if peak["generator"] is None:
            continue
        n = peak["n"]
        c_i, c_q = scale_of(x[n], threshold[n])
        for index in range(127 - peak["length"], 128 + peak["length"]):
            target = n - 127 + index
            if 0 <= target < count:
                p_i, p_q = pulses[peak["bank"]][index]
                acc[target][0] += rnd(c_i * p_i - c_q * p_q, 15)
                acc[target][1] += rnd(c_i * p_q + c_q * p_i, 15)
    y = [(sat16(x[n][0] - acc[n][0]), sat16(x[n][1] - acc[n][1])) for n in range(count)]
    return y, len(misses), decisions


def dense_bursts(rng, count, amplitude=20000):
    i = rng.integers(-2000, 2000, count)
    q = rng.integers(-2000, 2000, count)
    for start in rng.integers(0, count - 200, count // 150):
        width = int(rng.integers(5, 120))
        i[start:start + width] = rng.integers(-amplitude, amplitude, width)
        q[start:start + width] = rng.integers(-amplitude, amplitude, width)
    return i.astype(np.int64), q.astype(np.int64)


def random_banks(rng):
    return rng.integers(-20000, 20000, size=(2, 255, 2)).astype(np.int64)


def piecewise(rng, count, values, pieces=4):
    out = np.empty(count, dtype=np.int64)
    bounds = np.sort(rng.choice(np.arange(1, count), pieces - 1, replace=False))
    for segment, (start, end) in enumerate(zip(np.r_[0, bounds], np.r_[bounds, count])):
        out[start:end] = values[segment % len(values)]
    return out


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_normal_stage_matches_queue_transcription(seed):
    rng = np.random.default_rng(seed)
    count = 3000
    x_i, x_q = dense_bursts(rng, count)
    threshold = piecewise(rng, count, [9000, 12000])
    win_half = piecewise(rng, count, [0, 2, 5])
    length = piecewise(rng, count, [int(v) for v in rng.integers(0, 128, 4)])
    bank = piecewise(rng, count, [0, 1])
    pulses = random_banks(rng)
    enabled = np.ones(count, dtype=bool)
    result = cfr.run_stage(x_i, x_q, enabled, threshold, win_half, bank, pulses[None], half=length)
    x = list(zip(x_i.tolist(), x_q.tolist()))
    expected, misses, decisions = reference_stage(
        x, threshold.tolist(), win_half.tolist(), length.tolist(), bank.tolist(), pulses.tolist())
    assert result.peaks.tolist() == sorted(peak["n"] for peak in decisions.values())
    assert result.misses == misses
    assert np.array_equal(result.y_i, [v[0] for v in expected])
    assert np.array_equal(result.y_q, [v[1] for v in expected])
    assert misses > 0 and len(result.peaks) > misses


def test_pulse_length_example():
    """L = 40: i0 = 80, i1 = 167, a peak at 1000 occupies 953 to 1040 and plays 960 to 1040."""
    assert cfr.row_span(np.array([40, 127, 0]))[0].tolist() == [80, 0, 120]
    assert cfr.row_span(np.array([40, 127, 0]))[1].tolist() == [167, 254, 127]
    count = 1400
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    x_i[1000] = 20000
    pulses = np.zeros((1, 2, 255, 2), dtype=np.int64)
    pulses[0, 0, :, 0] = 1000
    full = np.full(count, 40)
    result = cfr.run_stage(x_i, x_q, np.ones(count, dtype=bool), np.full(count, 10000), np.zeros(count, dtype=int),
                           np.zeros(count, dtype=int), pulses, half=full)
    touched = np.flatnonzero(result.y_i != x_i)
    assert touched[0] == 960 and touched[-1] == 1040 and len(touched) == 81


def test_shorter_pulses_free_generators_sooner():
    """Nine peaks 30 samples apart: with 255 taps the ninth misses, with L = 15 none does."""
    count = 1200
    x_i = np.zeros(count, dtype=np.int64)
    peaks = 100 + 30 * np.arange(9)
    x_i[peaks] = 20000
    x_q = np.zeros(count, dtype=np.int64)
    pulses = np.zeros((1, 2, 255, 2), dtype=np.int64)
    pulses[0, 0, 127, 0] = 32767
    common = (np.ones(count, dtype=bool), np.full(count, 10000), np.zeros(count, dtype=int), np.zeros(count, dtype=int),
              pulses)
    full = cfr.run_stage(x_i, x_q, *common, half=np.full(count, 127))
    short = cfr.run_stage(x_i, x_q, *common, half=np.full(count, 15))
    assert full.generator.tolist() == list(range(8)) + [-1]
    assert short.misses == 0 and set(short.generator.tolist()) <= {0, 1}


def test_full_queue_drops_the_new_peak():
    """L = 0 delays every peak by 120 clocks, so a run of peaks fills the 16 entries."""
    count = 400
    x_i = np.zeros(count, dtype=np.int64)
    x_i[100:140] = 20000
    x_q = np.zeros(count, dtype=np.int64)
    pulses = np.zeros((1, 2, 255, 2), dtype=np.int64)
    result = cfr.run_stage(x_i, x_q, np.ones(count, dtype=bool), np.full(count, 10000), np.zeros(count, dtype=int),
                           np.zeros(count, dtype=int), pulses, half=np.zeros(count, dtype=int))
    # Forty peaks, one per clock; sixteen are queued and the other 24 find the queue full.
    # The queued ones come due one per clock, and a generator takes a new peak only 23 clocks
    # after its last one, so eight are served and eight miss.
    assert len(result.peaks) == 40
    assert result.generator[:8].tolist() == list(range(8)) and (result.generator[8:] < 0).all()


def test_row_lead_keeps_a_generator_23_clocks():
    """One-row pulses 8 samples apart do not overlap, but each generator waits 23 clocks."""
    count = 600
    x_i = np.zeros(count, dtype=np.int64)
    x_i[100 + 8 * np.arange(12)] = 20000
    x_q = np.zeros(count, dtype=np.int64)
    pulses = np.zeros((1, 2, 255, 2), dtype=np.int64)
    result = cfr.run_stage(x_i, x_q, np.ones(count, dtype=bool), np.full(count, 10000), np.zeros(count, dtype=int),
                           np.zeros(count, dtype=int), pulses, half=np.zeros(count, dtype=int))
    assert result.generator.tolist() == [0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 1, 2]


# Wide stage, two lanes per clock

def reference_wide_stage(x, threshold, win_half, length, bank, lead, partner):
    """Plain transcription of a wide stage; settings per clock m, samples per w = 2m + l."""
    count = len(x)
    power = [i * i + q * q for i, q in x]
    decisions = {}
    for m in range(count // 2):
        # A win_half of 0 acts as 1 in wide mode.
        candidates = [w for w in (2 * m, 2 * m + 1) if is_peak(power, w, threshold[m], max(win_half[m], 1))]
        if not candidates:
            continue
        assert len(candidates) == 1
        w = candidates[0]
        lane = w - 2 * m
        first, last = span(length[m])
        decisions[m + 32] = {"w": w, "m": m, "due": m + 32 + first, "first": m - 127 + first,
                             "last": m - 127 + last + lane, "length": length[m], "bank": bank[m]}
    misses = queue_clocks(decisions, count + 400)
    acc = [[0, 0] for _ in range(count)]
    for peak in decisions.values():
        if peak["generator"] is None:
            continue
        w, m = peak["w"], peak["m"]
        c_i, c_q = scale_of(x[w], threshold[m])
        lane = w - 2 * m
        for index in range(127 - peak["length"], 128 + peak["length"]):
            # The lead's index lands on lane l of clock m - 127 + index, the partner's on the
            # other lane, one clock later for a lane-1 peak.
            plays = [(lead[peak["bank"]][index], 2 * (m - 127 + index) + lane),
                     (partner[peak["bank"]][index], 2 * (m - 127 + index + lane) + 1 - lane)]
            for (p_i, p_q), target in plays:
                if 0 <= target < count:
                    acc[target][0] += rnd(c_i * p_i - c_q * p_q, 15)
                    acc[target][1] += rnd(c_i * p_q + c_q * p_i, 15)
    y = [(sat16(x[w][0] - acc[w][0]), sat16(x[w][1] - acc[w][1])) for w in range(count)]
    return y, len(misses), decisions


@pytest.mark.parametrize("seed", [4, 5, 6])
def test_wide_stage_matches_lane_transcription(seed):
    rng = np.random.default_rng(seed)
    clocks = 2000
    x_i, x_q = dense_bursts(rng, 2 * clocks)
    per_clock = {
        "threshold": piecewise(rng, clocks, [9000, 12000]),
        "win_half": piecewise(rng, clocks, [0, 1, 4]),
        "length": piecewise(rng, clocks, [int(v) for v in rng.integers(0, 128, 4)]),
        "bank": piecewise(rng, clocks, [0, 1]),
    }
    lanes = {name: np.repeat(values, 2) for name, values in per_clock.items()}
    lead = random_banks(rng)
    partner = random_banks(rng)
    result = cfr_wide.run_stage_wide(x_i, x_q, np.ones(2 * clocks, dtype=bool), lanes["threshold"], lanes["win_half"],
                                     lanes["bank"], lanes["length"], lead[None], partner[None])
    x = list(zip(x_i.tolist(), x_q.tolist()))
    expected, misses, decisions = reference_wide_stage(
        x, *(per_clock[name].tolist() for name in ("threshold", "win_half", "length", "bank")), lead.tolist(),
        partner.tolist())
    assert result.peaks.tolist() == sorted(peak["w"] for peak in decisions.values())
    assert result.misses == misses
    assert np.array_equal(result.y_i, [v[0] for v in expected])
    assert np.array_equal(result.y_q, [v[1] for v in expected])
    assert (result.lanes == 1).any() and (result.lanes == 0).any() and misses > 0


@pytest.mark.parametrize("length", [127, 60, 3])
@pytest.mark.parametrize("peak", [2000, 2001, 3002, 3003])
def test_wide_pulse_placement_against_direct_convolution(length, peak):
    """An isolated peak: the stage subtracts round(c * U[u], 15) at w - 254 + u, for the 509-tap U."""
    rng = np.random.default_rng(peak + length)
    carriers = [(-150e6, 98e6, 1.0), (150e6, 98e6, 0.7)]
    pulse = cfr_wide.design_wide_pulse(carriers, half=length)
    lead, partner = (np.stack([banks.real, banks.imag], -1).astype(np.int64)[None]
                     for banks in cfr_wide.wide_bank_pair(pulse))
    count = 5000
    x_i = rng.integers(-300, 300, count).astype(np.int64)
    x_q = rng.integers(-300, 300, count).astype(np.int64)
    x_i[peak], x_q[peak] = 21000, -9000
    threshold = 10000
    full = np.ones(count, dtype=bool)
    result = cfr_wide.run_stage_wide(
        x_i, x_q, full, np.full(count, threshold), np.full(count, 7), np.zeros(count, dtype=int),
        np.full(count, length), lead, partner)
    assert result.peaks.tolist() == [peak] and result.generator.tolist() == [0]

    magnitude = math.isqrt(21000 ** 2 + 9000 ** 2)
    a = 32768 - ((threshold * ((1 << 31) // magnitude)) >> 16)
    c = complex(rnd(21000 * a, 15), rnd(-9000 * a, 15))
    u_i = pulse.real.astype(np.int64)
    u_q = pulse.imag.astype(np.int64)
    contribution_i = (int(c.real) * u_i - int(c.imag) * u_q + (1 << 14)) >> 15
    contribution_q = (int(c.real) * u_q + int(c.imag) * u_i + (1 << 14)) >> 15
    expected_i = x_i.copy()
    expected_q = x_q.copy()
    expected_i[peak - 254:peak + 255] -= contribution_i
    expected_q[peak - 254:peak + 255] -= contribution_q
    assert np.array_equal(result.y_i, expected_i)
    assert np.array_equal(result.y_q, expected_q)
    # The window of 4L + 1 taps ends on both sides of the centre.
    touched = np.flatnonzero((result.y_i != x_i) | (result.y_q != x_q))
    assert touched[0] >= peak - 2 * length and touched[-1] <= peak + 2 * length


def test_wide_window_of_zero_acts_as_one():
    """Two samples of one clock above the threshold: the larger is the peak, lane 0 on a tie."""
    count = 400
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    x_i[100], x_i[101] = 15000, 16000   # lane 1 larger
    x_i[200], x_i[201] = 16000, 16000   # tie, lane 0
    x_i[300], x_i[301] = 17000, 16000   # lane 0 larger
    zeros = np.zeros(count, dtype=int)
    banks = np.zeros((1, 2, 255, 2), dtype=np.int64)
    result = cfr_wide.run_stage_wide(x_i, x_q, np.ones(count, dtype=bool), np.full(count, 10000), zeros, zeros,
                                     np.full(count, 127), banks, banks)
    assert result.peaks.tolist() == [101, 200, 300] and result.misses == 0
    # Three rising samples over two clocks: with a window of one only the last is a peak,
    # where a window of 0 in normal mode would take all three.
    x_i[150:153] = [12000, 13000, 14000]
    result = cfr_wide.run_stage_wide(x_i, x_q, np.ones(count, dtype=bool), np.full(count, 10000), zeros, zeros,
                                     np.full(count, 127), banks, banks)
    assert result.peaks.tolist() == [101, 152, 200, 300]


def test_wide_generator_pair_held_one_clock_more_for_lane_one():
    """With L = 15 a lane-0 peak occupies 32 lane clocks and a lane-1 peak 33."""
    count = 800
    zeros = np.zeros(count, dtype=int)
    banks = np.zeros((1, 2, 255, 2), dtype=np.int64)
    for lane, expected in ((0, [0] * 9), (1, [0] + [1, 0] * 4)):
        x_i = np.zeros(count, dtype=np.int64)
        # Peaks on clocks 32 apart: a lane-0 pulse ends before the next starts.
        x_i[2 * (100 + 32 * np.arange(9)) + lane] = 20000
        result = cfr_wide.run_stage_wide(x_i, zeros.astype(np.int64), np.ones(count, dtype=bool),
                                         np.full(count, 10000), zeros, zeros, np.full(count, 15), banks, banks)
        assert result.generator.tolist() == expected, lane


def test_split_wide_pulse_layout():
    pulse = np.arange(509) + 1j * np.arange(509)
    lead, partner = cfr_wide.split_wide_pulse(pulse)
    assert len(lead) == 255 and len(partner) == 255
    assert lead[127] == pulse[254] and partner[126] == pulse[253] and partner[127] == pulse[255]
    assert partner[254] == 0 and lead[254] == pulse[508]


def test_overlapping_wide_pulses_against_direct_convolution():
    """Eight peaks on both lanes whose pulses overlap, against the sum of their 509-tap copies."""
    rng = np.random.default_rng(44)
    pulse = cfr_wide.design_wide_pulse([(-150e6, 98e6, 1.0), (150e6, 98e6, 1.0)], half=127)
    lead, partner = (np.stack([banks.real, banks.imag], -1).astype(np.int64)[None]
                     for banks in cfr_wide.wide_bank_pair(pulse))
    count = 4000
    x_i = rng.integers(-300, 300, count).astype(np.int64)
    x_q = rng.integers(-300, 300, count).astype(np.int64)
    peaks = 1000 + 37 * np.arange(8) + rng.integers(0, 2, 8)
    x_i[peaks] = rng.integers(15000, 22000, 8)
    x_q[peaks] = rng.integers(-9000, 9000, 8)
    threshold = 10000
    result = cfr_wide.run_stage_wide(
        x_i, x_q, np.ones(count, dtype=bool), np.full(count, threshold), np.full(count, 7), np.zeros(count, dtype=int),
        np.full(count, 127), lead, partner)
    assert result.peaks.tolist() == peaks.tolist() and result.misses == 0
    assert set(result.lanes.tolist()) == {0, 1}

    expected_i = x_i.copy()
    expected_q = x_q.copy()
    u_i = pulse.real.astype(np.int64)
    u_q = pulse.imag.astype(np.int64)
    for w in peaks:
        c_i, c_q = scale_of((int(x_i[w]), int(x_q[w])), threshold)
        expected_i[w - 254:w + 255] -= (c_i * u_i - c_q * u_q + (1 << 14)) >> 15
        expected_q[w - 254:w + 255] -= (c_i * u_q + c_q * u_i + (1 << 14)) >> 15
    assert np.array_equal(result.y_i, np.clip(expected_i, -32768, 32767))
    assert np.array_equal(result.y_q, np.clip(expected_q, -32768, 32767))
