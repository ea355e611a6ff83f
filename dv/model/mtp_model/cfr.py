"""Bit-exact model of the crest-factor reduction of one chain, and a pulse design for tests."""

from collections import deque
from dataclasses import dataclass, replace

import numpy as np

from . import fixed
from .transmit import apply_gain, halfband, predistort

STAGES = 3
GENERATORS = 8
TAPS = 255
CENTRE = 127
ROWS = 32
TAPS_PER_ROW = 8
MAX_WIN_HALF = 7
STAGE_DEPTH = 192
CLIP_DEPTH = 40
DEPTH = STAGES * STAGE_DEPTH + CLIP_DEPTH
DECIDE_DELAY = 32
QUEUE_DEPTH = 16
ROW_LEAD = 23
COMPOSITE_RATE = 368.64e6


@dataclass
class CfrSettings:
    """CFR configuration per composite sample, as int64 arrays of the stream length."""

    stages: np.ndarray
    thresholds: np.ndarray  # (STAGES, N)
    win_half: np.ndarray  # (STAGES, N)
    clip_enable: np.ndarray
    clip_threshold: np.ndarray
    pulse_bank: np.ndarray
    pulse_half: np.ndarray = None  # length L of the selected bank, 127 if omitted

    @classmethod
    def from_schedule(cls, schedule, count, ratio=3):
        """Settings of composite samples 0..count-1, ratio samples per strobe."""
        segment = schedule.segment_of_strobe(np.arange(count) // ratio)
        field = schedule.field
        return cls(
            stages=field(lambda c: c.cfr.stages, segment),
            thresholds=np.stack([field(lambda c, s=s: c.cfr.thresholds[s], segment) for s in range(STAGES)]),
            win_half=np.stack([field(lambda c, s=s: c.cfr.win_half[s], segment) for s in range(STAGES)]),
            clip_enable=field(lambda c: int(c.cfr.clip_enable), segment).astype(bool),
            clip_threshold=field(lambda c: c.cfr.clip_threshold, segment),
            pulse_bank=field(lambda c: c.cfr.pulse_bank, segment),
            pulse_half=field(lambda c: c.cfr.pulse_half[c.cfr.pulse_bank], segment),
        )

    @classmethod
    def constant(cls, count, config):
        """Settings of one CfrConfig for every sample."""
        full = lambda value: np.full(count, int(value), dtype=np.int64)
        return cls(
            stages=full(config.stages),
            thresholds=np.stack([full(t) for t in config.thresholds]),
            win_half=np.stack([full(h) for h in config.win_half]),
            clip_enable=full(config.clip_enable).astype(bool),
            clip_threshold=full(config.clip_threshold),
            pulse_bank=full(config.pulse_bank),
            pulse_half=full(config.pulse_half[config.pulse_bank]),
        )

    def half(self, count):
        if self.pulse_half is None:
            return np.full(count, CENTRE, dtype=np.int64)
        return np.asarray(self.pulse_half, dtype=np.int64)


@dataclass
class StageResult:
    y_i: np.ndarray
    y_q: np.ndarray
    peaks: np.ndarray  # sample index of every qualified peak
    generator: np.ndarray  # generator given each peak, -1 for a miss
    sat: np.ndarray  # output samples where a rail saturated

    @property
    def misses(self):
        return int((self.generator < 0).sum())


@dataclass
class CfrResult:
    y_i: np.ndarray
    y_q: np.ndarray
    stages: list
    clipped: np.ndarray  # clip event per sample

    @property
    def miss_counts(self):
        return [stage.misses for stage in self.stages]

    @property
    def clip_count(self):
        return int(self.clipped.sum())


def pulse_array(pulses):
    """Both banks as an int64 array (bank, tap, rail) from complex or (bank, tap, rail) input."""
    pulses = np.asarray(pulses)
    if np.iscomplexobj(pulses):
        pulses = np.stack([pulses.real, pulses.imag], axis=-1)
    pulses = np.asarray(pulses, dtype=np.int64)
    if pulses.shape != (2, TAPS, 2):
        raise ValueError(f"pulse banks must have shape (2, {TAPS}, 2), got {pulses.shape}")
    if pulses.min() < -32768 or pulses.max() > 32767:
        raise ValueError("pulse taps must fit 16 bits")
    return pulses


def _neighbour(p, offset):
    """p[n + offset], zero outside the stream."""
    index = np.arange(len(p)) + offset
    inside = (index >= 0) & (index < len(p))
    return np.where(inside, p[np.clip(index, 0, len(p) - 1)], 0)


def find_peaks(p, threshold, win_half, enabled):
    """Peak flags per sample from the power, with the settings that apply to each sample."""
    peak = enabled & (p > threshold * threshold)
    for distance in range(1, MAX_WIN_HALF + 1):
        inside = win_half >= distance
        earlier = p > _neighbour(p, -distance)
        later = p >= _neighbour(p, distance)
        peak &= ~inside | (earlier & later)
    return peak


def scale(x_i, x_q, threshold):
    """Cancellation amplitude (c_I, c_Q) of peaks above threshold."""
    magnitude = fixed.magnitude(x_i, x_q)
    reciprocal = (1 << 31) // magnitude
    k = (threshold * reciprocal) >> 16
    a = 32768 - k
    return fixed.rnd(x_i * a, 15), fixed.rnd(x_q * a, 15)


def row_span(half):
    """First and last index (i0, i1) a generator steps through for pulse length L."""
    half = np.asarray(half, dtype=np.int64)
    first = 8 * ((CENTRE - half) >> 3)
    last = np.minimum(8 * ((CENTRE + half) >> 3) + 7, TAPS - 1)
    return first, last


def schedule_peaks(decided, due, first, last):
    """Peak queue and generators of one stage; the generator of each peak, or -1 for a miss.

    Peaks are given in the order they are decided, at most one per clock. decided and due
    are clocks, first and last the span of samples (or lane clocks) the pulse occupies.
    """
    count = len(decided)
    chosen = np.full(count, -1, dtype=np.int64)
    busy_until = np.full(GENERATORS, -(1 << 40), dtype=np.int64)
    last_due = np.full(GENERATORS, -(1 << 40), dtype=np.int64)
    queue = deque()
    index = 0
    last_leave = None
    while index < count or queue:
        clocks = []
        if index < count:
            clocks.append(int(decided[index]))
        if queue:
            head_due = int(due[queue[0]])
            clocks.append(head_due if last_leave is None else max(head_due, last_leave + 1))
        t = min(clocks)

        # Join the tail
        if index < count and decided[index] == t:
            head_leaves = bool(queue) and due[queue[0]] <= t
            if len(queue) < QUEUE_DEPTH or head_leaves:
                queue.append(index)
            index += 1

        # Head leaves
        if queue and due[queue[0]] <= t:
            peak = queue.popleft()
            last_leave = t
            if due[peak] == t:
                # A generator also needs its row lead free, so its last peak must be due
                # ROW_LEAD clocks before this one, even when the pulses do not overlap.
                free = np.flatnonzero((busy_until < first[peak]) & (t - last_due >= ROW_LEAD))
                if len(free):
                    chosen[peak] = free[0]
                    busy_until[free[0]] = last[peak]
                    last_due[free[0]] = t
    return chosen


def allocate(peaks, half=None):
    """Generator of each peak at samples in time order, or -1 when it is missed."""
    peaks = np.asarray(peaks, dtype=np.int64)
    half = np.full(len(peaks), CENTRE, dtype=np.int64) if half is None else np.asarray(half, dtype=np.int64)
    first, last = row_span(half)
    decided = peaks + DECIDE_DELAY
    return schedule_peaks(decided, decided + first, peaks - CENTRE + first, peaks - CENTRE + last)


def played_taps(pulses, version, bank, half):
    """Taps (peaks, index, rail) of each played pulse, zero outside 127 - L to 127 + L."""
    taps = pulses[version, bank]
    index = np.arange(TAPS)[None, :]
    inside = (index >= CENTRE - half[:, None]) & (index <= CENTRE + half[:, None])
    return taps * inside[..., None]


def accumulate(acc_i, acc_q, c_i, c_q, taps, target, offset):
    p_i, p_q = taps[..., 0], taps[..., 1]
    g_i = fixed.rnd(c_i[:, None] * p_i - c_q[:, None] * p_q, 15)
    g_q = fixed.rnd(c_i[:, None] * p_q + c_q[:, None] * p_i, 15)
    np.add.at(acc_i, target.reshape(-1) + offset, g_i.reshape(-1))
    np.add.at(acc_q, target.reshape(-1) + offset, g_q.reshape(-1))


def run_stage(x_i, x_q, enabled, threshold, win_half, bank, pulses, version=None, half=None):
    """One stage; pulses is (version, bank, tap, rail) and version gives each sample's entry.

    half is the pulse length L that applies to each sample (127 if omitted).
    """
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    count = len(x_i)
    if version is None:
        version = np.zeros(count, dtype=np.int64)
    if half is None:
        half = np.full(count, CENTRE, dtype=np.int64)
    p = x_i * x_i + x_q * x_q
    peaks = np.flatnonzero(find_peaks(p, threshold, win_half, enabled))
    generator = allocate(peaks, half[peaks])
    played = peaks[generator >= 0]

    acc_i = np.zeros(count + 2 * TAPS, dtype=np.int64)
    acc_q = np.zeros(count + 2 * TAPS, dtype=np.int64)
    if len(played):
        c_i, c_q = scale(x_i[played], x_q[played], threshold[played])
        taps = played_taps(pulses, version[played], bank[played], half[played])
        # Index TAPS in the padded accumulators is sample 0.
        target = played[:, None] - CENTRE + np.arange(TAPS)[None, :]
        accumulate(acc_i, acc_q, c_i, c_q, taps, target, TAPS)
    y_i, sat_i = fixed.sat16(x_i - acc_i[TAPS : TAPS + count])
    y_q, sat_q = fixed.sat16(x_q - acc_q[TAPS : TAPS + count])
    return StageResult(y_i, y_q, peaks, generator, sat_i | sat_q)


def clip(x_i, x_q, enabled, threshold):
    """Hard clipper; returns (y_i, y_q, clip event per sample)."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    magnitude = fixed.magnitude(x_i, x_q)
    event = enabled & (magnitude > threshold)
    safe = np.maximum(magnitude, 1)
    a = (threshold * ((1 << 31) // safe)) >> 16
    y_i = np.where(event, fixed.rnd(x_i * a, 15), x_i)
    y_q = np.where(event, fixed.rnd(x_q * a, 15), x_q)
    return y_i, y_q, event


def run_cfr(s_i, s_q, settings, pulses, version=None):
    """CFR output for composite samples s[0..N-1] (zero before sample 0) under per-sample settings.

    pulses holds both banks, or a list of bank pairs when the banks are rewritten during the
    run; then version[n] picks the pair that a peak at sample n reads.
    """
    if isinstance(pulses, (list, tuple)):
        pulses = np.stack([pulse_array(p) for p in pulses])
    else:
        pulses = pulse_array(pulses)[None]
    y_i = np.asarray(s_i, dtype=np.int64)
    y_q = np.asarray(s_q, dtype=np.int64)
    stages = []
    for stage in range(STAGES):
        enabled = settings.stages > stage
        result = run_stage(
            y_i, y_q, enabled, settings.thresholds[stage], settings.win_half[stage], settings.pulse_bank, pulses,
            version, settings.half(len(y_i)),
        )
        stages.append(result)
        y_i, y_q = result.y_i, result.y_q
    y_i, y_q, clipped = clip(y_i, y_q, settings.clip_enable, settings.clip_threshold)
    return CfrResult(y_i, y_q, stages, clipped)


# Transmit chain with the CFR inserted

@dataclass
class CfrChain:
    """The transmit model's result with the CFR applied, and the CFR's own result."""

    chain: object
    cfr: CfrResult

    def events(self):
        events = self.chain.events()
        events["cfr_miss"] = self.cfr.miss_counts
        events["clip"] = self.cfr.clip_count
        return events


def apply_to_chain(result, schedule, pulses, lut=None):
    """Insert the CFR into a ChainResult of transmit.run_chain and recompute what follows it."""
    count = len(result.s_i)
    settings = CfrSettings.from_schedule(schedule, count)
    cfr = run_cfr(result.s_i, result.s_q, settings, pulses)
    z_i, z_q, hb_sat = halfband(cfr.y_i, cfr.y_q)

    segment = schedule.segment_of_sample(np.arange(count))
    pair_of_sample = np.repeat(segment, 2)
    field = schedule.field
    bank = field(lambda c: c.dpd.lut_bank, pair_of_sample)
    branch_en = field(lambda c: c.dpd.branch_en, pair_of_sample)
    bypass = field(lambda c: c.dpd.bypass, pair_of_sample).astype(bool)
    sample_delay = np.stack([field(lambda c, b=b: c.dpd.delays()[0][b], pair_of_sample) for b in range(8)])
    envelope_delay = np.stack([field(lambda c, b=b: c.dpd.delays()[1][b], pair_of_sample) for b in range(8)])
    y_i, y_q, dpd_sat = predistort(z_i, z_q, bank, branch_en, sample_delay, envelope_delay, bypass, lut)

    out_gain = field(lambda c: c.out_gain, pair_of_sample)
    o_i, o_q, out_sat = apply_gain(y_i, y_q, out_gain)
    enabled = field(lambda c: c.enable, pair_of_sample).astype(bool)
    chain = replace(
        result,
        z_i=z_i,
        z_q=z_q,
        hb_sat=hb_sat,
        y_i=y_i,
        y_q=y_q,
        dpd_sat=dpd_sat,
        dac_i=np.where(enabled, o_i, 0),
        dac_q=np.where(enabled, o_q, 0),
        out_sat=out_sat & enabled,
    )
    return CfrChain(chain, cfr)


def run_chain_cfr(carriers, schedule, pulses, lut=None, valid=None):
    """transmit.run_chain with the CFR of each sample's configuration in place."""
    from .transmit import run_chain

    result = run_chain(carriers, schedule, lut=lut, valid=valid)
    return apply_to_chain(result, schedule, pulses, lut=lut)


# Pulse store layout

def pulse_rows(pulse):
    """One bank as 32 rows of 256 bits, tap 8j + i of row j in bits [32i+31:32i], tap 255 zero."""
    taps = pulse_array(np.stack([pulse, pulse]))[0]
    words = np.zeros(ROWS * TAPS_PER_ROW, dtype=np.int64)
    words[:TAPS] = fixed.pack_iq(taps[:, 0], taps[:, 1])
    rows = []
    for row in range(ROWS):
        value = 0
        for lane in range(TAPS_PER_ROW):
            value |= int(words[TAPS_PER_ROW * row + lane]) << (32 * lane)
        rows.append(value)
    return rows


def pulse_table_bytes(pulse):
    """The 1,024-byte import table of one bank: taps in order as little-endian {Q, I} words."""
    taps = pulse_array(np.stack([pulse, pulse]))[0]
    words = np.zeros(ROWS * TAPS_PER_ROW, dtype=np.int64)
    words[:TAPS] = fixed.pack_iq(taps[:, 0], taps[:, 1])
    return words.astype("<u4").tobytes()


# Cancellation pulse design

def design_pulse(carriers, rate=COMPOSITE_RATE, taps=TAPS, beta=6.0):
    """Composite cancellation pulse for a carrier layout, as complex Q1.15 taps.

    carriers is a list of (offset in Hz, occupied bandwidth in Hz, weight). Each carrier
    contributes a band-limited sinc of its bandwidth moved to its offset, weighted, and the
    sum is Kaiser windowed and scaled so the centre tap is 32767 + 0j.
    """
    t = np.arange(taps) - taps // 2
    pulse = np.zeros(taps, dtype=complex)
    for offset, bandwidth, weight in carriers:
        lowpass = bandwidth / rate * np.sinc(bandwidth / rate * t)
        pulse += weight * lowpass * np.exp(2j * np.pi * offset / rate * t)
    pulse *= np.kaiser(taps, beta)
    pulse *= 32767 / pulse[taps // 2].real
    i = np.clip(np.round(pulse.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(pulse.imag), -32768, 32767).astype(np.int64)
    q[taps // 2] = 0
    return i + 1j * q
