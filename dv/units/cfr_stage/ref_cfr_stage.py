"""Reference of one CFR cancellation stage, from the Crest-factor reduction specification,
section Stage, and from the CFR section of the 400 MHz mode chapter."""

from dataclasses import dataclass, field
from math import isqrt

import numpy as np

TAPS = 255
CENTRE = 127
GENERATORS = 8
ROWS = 32
QUEUE_DEPTH = 16
# Clocks from a sample entering the stage to the decision on it
DECIDE = 32
# Row lead of a generator, from the due clock to its first index
LEAD = 23
WIDE_TAPS = 2 * TAPS - 1
WIDE_CENTRE = 2 * CENTRE


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(values):
    return np.clip(values, -32768, 32767)


def scale(x_i, x_q, threshold):
    power = x_i * x_i + x_q * x_q
    magnitude = isqrt(power)
    recip = (1 << 31) // magnitude
    a = 32768 - ((threshold * recip) >> 16)
    return rnd(x_i * a, 15), rnd(x_q * a, 15)


def is_peak(power, n, threshold, half):
    if power[n] <= threshold * threshold:
        return False
    for m in range(n - half, n):
        if power[n] <= (power[m] if m >= 0 else 0):
            return False
    for m in range(n + 1, n + half + 1):
        if m < len(power) and power[n] < power[m]:
            return False
    return True


def index_range(length):
    """First and last index a generator steps through for a bank of this length."""
    first = 8 * ((CENTRE - length) >> 3)
    last = min(8 * ((CENTRE + length) >> 3) + 7, TAPS - 1)
    return first, last


def masked(taps, length):
    """The taps of a bank as played with this length, zero outside 127 - L to 127 + L."""
    out = np.array(taps, dtype=np.int64)
    out[: CENTRE - length] = 0
    out[CENTRE + length + 1 :] = 0
    return out


@dataclass
class Peak:
    clock: int
    lane: int
    scale: tuple
    bank: int
    length: int


@dataclass
class Result:
    peaks: list = field(default_factory=list)
    """(lane clock, lane, generator) of every peak that took a generator"""
    missed: list = field(default_factory=list)
    """(lane clock, lane, kind) of every miss, kind 'full', 'late' or 'busy'"""
    miss_events: list = field(default_factory=list)
    """clocks in which the stage raises its miss event"""
    held: list = field(default_factory=list)
    """(generator, first lane clock, last lane clock) of every pulse"""


def run_queue(decisions, end_clock):
    """The peak queue and generator allocation for decisions {clock d: Peak}.

    Generators are pairs in wide mode, and lane-1 pulses occupy one lane clock more.
    """
    result = Result()
    queue = []
    last_end = [None] * GENERATORS
    last_due = [None] * GENERATORS
    for t in range(end_clock):
        leaving = None
        arriving = decisions.get(t)
        if queue or arriving is not None:
            head = queue[0] if queue else arriving
            first, _ = index_range(head.length)
            if head.clock + DECIDE + first <= t:
                leaving = head
        if arriving is not None:
            if len(queue) == QUEUE_DEPTH and leaving is None:
                result.missed.append((arriving.clock, arriving.lane, "full"))
                result.miss_events.append(t + 1)
            else:
                queue.append(arriving)
        if leaving is None:
            continue
        queue.pop(0)
        first, last = index_range(leaving.length)
        if leaving.clock + DECIDE + first < t:
            result.missed.append((leaving.clock, leaving.lane, "late"))
            result.miss_events.append(t + 1)
            continue
        start = leaving.clock - CENTRE + first
        end = leaving.clock - CENTRE + last + leaving.lane
        free = [g for g in range(GENERATORS)
                if last_end[g] is None or (last_end[g] < start and t >= last_due[g] + LEAD)]
        if not free:
            result.missed.append((leaving.clock, leaving.lane, "busy"))
            result.miss_events.append(t + 1)
            continue
        generator = free[0]
        last_end[generator] = end
        last_due[generator] = t
        result.peaks.append((leaving.clock, leaving.lane, generator))
        result.held.append((generator, start, end))
    return result


def settings_of(entry):
    """(enable, threshold, win_half, bank, lengths) of one sample's settings tuple."""
    if len(entry) == 4:
        return (*entry, (CENTRE, CENTRE))
    return entry


def stage_full(x_i, x_q, settings, banks):
    """Normal-mode stage for samples 0..N-1 after reset: output rails and a Result.

    settings[n] is (enable, threshold, win_half, bank) or (enable, threshold, win_half, bank,
    (L0, L1)) for sample n, the lengths of the two banks defaulting to 127, and banks[n][b] is
    the content of bank b that a peak at sample n plays, a pair of integer arrays (P_I, P_Q) of
    255 taps. Samples past the end of the input are not known, so a peak whose window reaches
    past the end is not decided here and the caller must keep its input long enough.
    """
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    count = len(x_i)
    power = x_i * x_i + x_q * x_q
    decisions = {}
    for n in range(count):
        enable, threshold, half, bank, lengths = settings_of(settings[n])
        if not enable or n + half >= count or not is_peak(power, n, threshold, half):
            continue
        c = scale(int(x_i[n]), int(x_q[n]), threshold)
        decisions[n + DECIDE] = Peak(n, 0, c, bank, lengths[bank])
    result = run_queue(decisions, count + DECIDE + TAPS)
    by_clock = {d - DECIDE: p for d, p in decisions.items()}

    cancel_i = np.zeros(count + 2 * TAPS, dtype=np.int64)
    cancel_q = np.zeros(count + 2 * TAPS, dtype=np.int64)
    for n, _, _ in result.peaks:
        peak = by_clock[n]
        c_i, c_q = peak.scale
        p_i, p_q = banks[n][peak.bank]
        p_i = masked(p_i, peak.length)
        p_q = masked(p_q, peak.length)
        g_i = rnd(c_i * p_i - c_q * p_q, 15)
        g_q = rnd(c_i * p_q + c_q * p_i, 15)
        start = n - CENTRE + TAPS
        cancel_i[start : start + TAPS] += g_i
        cancel_q[start : start + TAPS] += g_q
    y_i = sat16(x_i - cancel_i[TAPS : TAPS + count])
    y_q = sat16(x_q - cancel_q[TAPS : TAPS + count])
    return y_i, y_q, result


def stage(x_i, x_q, settings, banks):
    """Output rails, missed peak samples and (sample, generator) of the allocated peaks."""
    y_i, y_q, result = stage_full(x_i, x_q, settings, banks)
    missed = [n for n, _, _ in result.missed]
    peaks = [(n, g) for n, _, g in result.peaks]
    return y_i, y_q, missed, peaks


def wide_candidate(power, w, threshold, half):
    """Peak rule of the 400 MHz mode on the wide power sequence; samples before 0 are zero."""
    if power[w] <= threshold * threshold:
        return False
    for v in range(w - half, w):
        if power[w] <= (power[v] if v >= 0 else 0):
            return False
    for v in range(w + 1, w + half + 1):
        if v < len(power) and power[w] < power[v]:
            return False
    return True


def wide_stage(lanes_i, lanes_q, settings, banks):
    """Wide-mode stage of a pair for lane clocks 0..N-1 after reset.

    lanes_i[l][m], lanes_q[l][m] are the samples of lane l in clock m (wide sample 2m + l).
    settings[m] is as for stage_full and applies to both lanes of clock m. banks[m][half][b] is
    bank b of the lead (half 0) or the partner (half 1) as a peak of clock m plays it. Returns
    the output rails per lane [lane][m] and a Result in lane clocks.
    """
    x_i = [np.asarray(v, dtype=np.int64) for v in lanes_i]
    x_q = [np.asarray(v, dtype=np.int64) for v in lanes_q]
    count = len(x_i[0])
    w_i = np.empty(2 * count, dtype=np.int64)
    w_q = np.empty(2 * count, dtype=np.int64)
    w_i[0::2], w_i[1::2] = x_i[0], x_i[1]
    w_q[0::2], w_q[1::2] = x_q[0], x_q[1]
    power = w_i * w_i + w_q * w_q

    decisions = {}
    for m in range(count):
        enable, threshold, half, bank, lengths = settings_of(settings[m])
        # A window half-width of 0 acts as 1 in wide mode
        half = max(half, 1)
        if not enable or 2 * m + 1 + half >= 2 * count:
            continue
        candidates = [l for l in (0, 1) if wide_candidate(power, 2 * m + l, threshold, half)]
        if not candidates:
            continue
        lane = candidates[0]
        if len(candidates) == 2 and power[2 * m + 1] > power[2 * m]:
            lane = 1
        w = 2 * m + lane
        c = scale(int(w_i[w]), int(w_q[w]), threshold)
        decisions[m + DECIDE] = Peak(m, lane, c, bank, lengths[bank])
    result = run_queue(decisions, count + DECIDE + TAPS)
    by_clock = {d - DECIDE: p for d, p in decisions.items()}

    placed = []
    for m, lane, _ in result.peaks:
        peak = by_clock[m]
        placed.append((m, lane, peak.scale, peak.length, banks[m][0][peak.bank], banks[m][1][peak.bank]))
    cancel_i, cancel_q = place_halves(count, placed)
    y_i = [sat16(x_i[l] - cancel_i[l]) for l in (0, 1)]
    y_q = [sat16(x_q[l] - cancel_q[l]) for l in (0, 1)]
    return y_i, y_q, result


def place_halves(count, placed):
    """Cancellation per lane [lane][m] from each half's bank, by the tap placement table.

    placed is a list of (lane clock m, lane, (c_I, c_Q), length, lead bank, partner bank), each
    bank a pair (P_I, P_Q) of 255 taps.
    """
    cancel_i = np.zeros((2, count + 3 * TAPS), dtype=np.int64)
    cancel_q = np.zeros((2, count + 3 * TAPS), dtype=np.int64)
    for m, lane, (c_i, c_q), length, lead, partner in placed:
        for half, (p_i, p_q) in enumerate((lead, partner)):
            p_i = masked(p_i, length)
            p_q = masked(p_q, length)
            g_i = rnd(c_i * p_i - c_q * p_q, 15)
            g_q = rnd(c_i * p_q + c_q * p_i, 15)
            target = half if lane == 0 else 1 - half
            shift = 1 if (lane == 1 and half == 1) else 0
            start = m - CENTRE + shift + TAPS
            cancel_i[target, start : start + TAPS] += g_i
            cancel_q[target, start : start + TAPS] += g_q
    return cancel_i[:, TAPS : TAPS + count], cancel_q[:, TAPS : TAPS + count]


def split_wide(u_i, u_q):
    """Even taps of a wide pulse of 509 taps for the lead's bank, odd taps for the partner's."""
    u_i = np.asarray(u_i, dtype=np.int64)
    u_q = np.asarray(u_q, dtype=np.int64)
    lead = (u_i[0::2].copy(), u_q[0::2].copy())
    partner = (np.append(u_i[1::2], 0), np.append(u_q[1::2], 0))
    return lead, partner


def direct_wide(count, peaks, pulse):
    """Cancellation of each lane by direct placement of the wide pulse on the wide sequence.

    peaks is a list of (wide sample w, (c_I, c_Q), length), pulse a pair (U_I, U_Q) of 509 taps.
    Tap u lands on wide sample w - 254 + u, and only taps 254 - 2L to 255 + 2L are played.
    """
    u_i = np.asarray(pulse[0], dtype=np.int64)
    u_q = np.asarray(pulse[1], dtype=np.int64)
    total_i = np.zeros(2 * count + 4 * WIDE_TAPS, dtype=np.int64)
    total_q = np.zeros(2 * count + 4 * WIDE_TAPS, dtype=np.int64)
    for w, (c_i, c_q), length in peaks:
        for u in range(WIDE_CENTRE - 2 * length, min(WIDE_CENTRE + 2 * length + 2, WIDE_TAPS)):
            v = w - WIDE_CENTRE + u + 2 * WIDE_TAPS
            total_i[v] += rnd(c_i * int(u_i[u]) - c_q * int(u_q[u]), 15)
            total_q[v] += rnd(c_i * int(u_q[u]) + c_q * int(u_i[u]), 15)
    wide_i = total_i[2 * WIDE_TAPS : 2 * WIDE_TAPS + 2 * count]
    wide_q = total_q[2 * WIDE_TAPS : 2 * WIDE_TAPS + 2 * count]
    return [wide_i[0::2], wide_i[1::2]], [wide_q[0::2], wide_q[1::2]]


def bank_rows(p_i, p_q):
    """The 32 rows of 256 bits of a bank, tap 8j + i of row j in bits [32i+31:32i], {Q, I}."""
    rows = []
    for row in range(ROWS):
        word = 0
        for lane in range(8):
            tap = 8 * row + lane
            if tap < TAPS:
                word |= ((int(p_q[tap]) & 0xFFFF) << 16 | (int(p_i[tap]) & 0xFFFF)) << (32 * lane)
        rows.append(word)
    return rows
