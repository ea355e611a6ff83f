"""Coefficient manager model: judging, rollback and freeze, the damped update and the LUT conversion."""

from dataclasses import dataclass, field
from enum import IntEnum

import numpy as np

MAX_COEFS = 24
BRANCHES = 8
MEMORY_BRANCHES = 4
LUT_ENTRIES = 64
MAX_TRIAL = 8
MAX_BASELINE = 8
REJECT_LIMIT = 3
SMALLEST_NORMAL = 2.0**-126
QUIET_NAN = 0x7FC00000


class Cause(IntEnum):
    NONE = 0
    CAPTURE = 1
    CONFIDENCE = 2
    DELAY_STEP = 3
    PIVOT = 4
    ROLLBACK = 5


class End(IntEnum):
    UPDATE = 0
    REJECT = 1
    MEASURE = 2
    HOLD = 3
    ABORT = 4
    REFUSED = 5


# Single precision as the shared units compute it

def f32(value):
    """Round float64 values to single precision with no lower exponent limit, then flush.

    Every sum or product of two singles is exact in float64 or rounded there in a way
    that a second rounding to 24 bits cannot change, so rounding the float64 result once
    more gives the unit's result.
    """
    value = np.asarray(value, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        tiny = np.abs(value) < 2.0**-100
        scaled = np.where(tiny, value * 2.0**64, value).astype(np.float32).astype(np.float64)
        result = np.where(tiny, scaled * 2.0**-64, scaled)
    result = np.where(np.abs(result) < SMALLEST_NORMAL, np.copysign(0.0, result), result)
    return result.astype(np.float32)


def flush(value):
    """Read denormal singles as zeros of their sign."""
    value = np.asarray(value, dtype=np.float32)
    return np.where(np.abs(value) < SMALLEST_NORMAL, np.copysign(np.float32(0), value), value).astype(np.float32)


def fadd(a, b):
    return f32(flush(a).astype(np.float64) + flush(b).astype(np.float64))


def fsub(a, b):
    return fadd(a, -flush(b))


def fmul(a, b):
    return f32(flush(a).astype(np.float64) * flush(b).astype(np.float64))


def f2i16(value):
    """Round to nearest, ties to even, saturate to 16 bits, NaN to 0."""
    value = np.asarray(value, dtype=np.float64)
    nan = np.isnan(value)
    rounded = np.clip(np.rint(np.where(nan, 0.0, value)), -32768, 32767)
    return np.where(nan, 0, rounded).astype(np.int64)


def bits(value):
    return int(np.asarray(value, dtype=np.float32).view(np.uint32))


def from_bits(word):
    return np.uint32(word).view(np.float32)


MEAN_LIMIT = np.float32(1.2589254)
VARIANCE_WEIGHT = np.float32(1.5848932)
NINE = np.float32(9.0)
SCATTER_RESET = np.float32(0.2)
LENGTH_SCALE = {2048: np.float32(1.0), 4096: np.float32(0.5), 8192: np.float32(0.25)}


def inverse(count):
    return np.float32(1.0 / count)


# Coefficient layout

def layout(orders):
    """(branch, power) of each coefficient index for the eight branch orders."""
    slots = []
    for branch, order in enumerate(orders):
        powers = range(order) if branch < MEMORY_BRANCHES else range(1, order + 1)
        slots += [(branch, power) for power in powers]
    return slots


def identity_set():
    coefs = np.zeros((MAX_COEFS, 2), dtype=np.float32)
    coefs[0, 0] = 1.0
    return coefs


def damped_update(coefs, delta, mu, count):
    """c + (mu / 128) * delta for the first count indices, rail by rail; the rest are 0."""
    step = np.float32(mu / 128.0)
    coefs = np.asarray(coefs, dtype=np.float32)
    delta = np.asarray(delta, dtype=np.float32)
    out = np.zeros((MAX_COEFS, 2), dtype=np.float32)
    out[:count] = fadd(coefs[:count], fmul(step, delta[:count]))
    return out


def lut_from_coefs(coefs, orders):
    """(8, 64, 2) int64 LUT entries of one bank, Q2.14, by Horner's rule in single precision."""
    coefs = np.asarray(coefs, dtype=np.float32)
    radius = (np.arange(LUT_ENTRIES) / 64.0).astype(np.float32)
    lut = np.zeros((BRANCHES, LUT_ENTRIES, 2), dtype=np.int64)
    start = 0
    for branch, order in enumerate(orders):
        if order == 0:
            continue
        block = coefs[start : start + order]
        start += order
        for rail in range(2):
            acc = np.full(LUT_ENTRIES, block[order - 1, rail], dtype=np.float32)
            for power in range(order - 2, -1, -1):
                acc = fadd(fmul(acc, radius), block[power, rail])
            if branch >= MEMORY_BRANCHES:
                acc = fmul(acc, radius)
            lut[branch, :, rail] = f2i16(fmul(acc, np.float32(16384.0)))
    return lut


# Judging

def capture_variance(level, sigma, length, scatter):
    """v = q * w + sigma * sigma with q = m * c and w = q * s, for a capture of length samples at level m."""
    q = fmul(level, scatter)
    w = fmul(q, LENGTH_SCALE[int(length)])
    return fadd(fmul(q, w), fmul(sigma, sigma))[()]


@dataclass
class Measurement:
    """Running set of corrected NMSE captures: S, V and the count k."""

    total: np.float32 = np.float32(0.0)
    variance_total: np.float32 = np.float32(0.0)
    count: int = 0

    def take(self, nmse, variance):
        self.total = fadd(self.total, nmse)[()]
        self.variance_total = fadd(self.variance_total, variance)[()]
        self.count += 1

    def mean(self):
        return fmul(self.total, inverse(self.count))[()]

    def variance(self):
        scale = inverse(self.count)
        return fmul(self.variance_total, fmul(scale, scale))[()]


@dataclass
class ChainState:
    good: np.ndarray = field(default_factory=identity_set)
    trial_coefs: np.ndarray = field(default_factory=identity_set)
    active_bank: int = 0
    good_bank: int = 0
    baseline: Measurement = None
    measurement: np.float32 = None
    measurement_variance: np.float32 = None
    trial: Measurement = None
    rejects: int = 0
    frozen: bool = False
    hold: bool = False
    freeze_irq: bool = False
    jobs: int = 0
    updates: int = 0
    reject_total: int = 0
    aborts: int = 0
    last_cause: Cause = Cause.NONE
    last_end: End = End.UPDATE

    @property
    def active(self):
        return self.trial_coefs if self.trial is not None else self.good

    def variance_of(self, nmse, sigma, length, scatter):
        """v of a capture at its own level."""
        return capture_variance(np.float32(nmse), np.float32(sigma), length, np.float32(scatter))


class Verdict(IntEnum):
    SOLVE = 0
    MEASURE = 1
    ROLLBACK = 2
    HOLD = 3
    CAPTURE = 4


class CoefModel:
    """Per-chain state of the coefficient manager, driven job step by job step."""

    def __init__(self, chains=1):
        self.chains = [ChainState() for _ in range(chains)]

    # Enable and transmit changes

    def enable(self, chain, lut_bank):
        state = self.chains[chain]
        state.active_bank = state.good_bank = lut_bank
        state.baseline = state.measurement = state.trial = None
        state.trial_coefs = state.good.copy()

    def rollback(self, chain):
        state = self.chains[chain]
        state.active_bank = state.good_bank
        state.trial = None
        state.trial_coefs = state.good.copy()

    def tx_change(self, chain):
        self.rollback(chain)
        state = self.chains[chain]
        state.baseline = state.measurement = None
        state.hold = False

    def pa_fault(self, chain):
        self.rollback(chain)
        state = self.chains[chain]
        state.baseline = state.measurement = None
        state.hold = False

    def unfreeze(self, chain):
        state = self.chains[chain]
        state.frozen = False
        state.rejects = 0

    def import_good(self, chain, index, value):
        self.chains[chain].good[index] = np.asarray(value, dtype=np.float32)

    # Job steps

    def judge(self, chain, nmse, sigma, length, scatter):
        """Step 3 for a capture of length samples and ADAPT_JUDGE_SCATTER = scatter.

        Returns the verdict, after the state change the specification gives."""
        state = self.chains[chain]
        nmse = np.float32(nmse)
        sigma = np.float32(sigma)
        scatter = np.float32(scatter)
        if not (np.isfinite(nmse) and np.isfinite(sigma)):
            return Verdict.CAPTURE
        variance = state.variance_of(nmse, sigma, length, scatter)
        if state.baseline is None:
            if state.measurement is None:
                state.measurement = nmse
                state.measurement_variance = variance
                return Verdict.MEASURE
            first = state.measurement
            if nmse <= fmul(MEAN_LIMIT, first) and first <= fmul(MEAN_LIMIT, nmse):
                state.baseline = Measurement()
                state.baseline.take(first, state.measurement_variance)
                state.baseline.take(nmse, variance)
                state.measurement = None
                return Verdict.SOLVE
            state.measurement = nmse
            state.measurement_variance = variance
            return Verdict.MEASURE
        if state.trial is None:
            base_mean = state.baseline.mean()
            one = capture_variance(base_mean, sigma, length, scatter)
            error = fsub(nmse, base_mean)
            if fmul(error, error) > fmul(fadd(one, state.baseline.variance()), NINE):
                state.baseline = None
                state.measurement = nmse
                state.measurement_variance = variance
                return Verdict.MEASURE
            if state.baseline.count < MAX_BASELINE:
                state.baseline.take(nmse, variance)
            return Verdict.SOLVE
        state.trial.take(nmse, variance)
        trial_mean = state.trial.mean()
        base_mean = state.baseline.mean()
        limit = fmul(MEAN_LIMIT, base_mean)
        spread = fadd(state.trial.variance(), fmul(VARIANCE_WEIGHT, state.baseline.variance()))
        difference = fsub(trial_mean, limit)
        decided = fmul(difference, difference) > fmul(NINE, spread)
        if difference > 0 and decided:
            self.rollback(chain)
            return Verdict.ROLLBACK
        if difference < 0 and decided:
            state.good = state.trial_coefs.copy()
            state.good_bank = state.active_bank
            state.baseline = state.trial
            state.trial = None
            return Verdict.SOLVE
        if state.trial.count >= MAX_TRIAL:
            self.rollback(chain)
            state.hold = state.baseline.count >= MAX_BASELINE
        return Verdict.HOLD

    def update(self, chain, delta, mu, orders):
        """Step 5: the new trial set and the LUT entries for the inactive bank."""
        state = self.chains[chain]
        count = sum(orders)
        coefs = damped_update(state.active, delta, mu, count)
        state.trial_coefs = coefs
        state.active_bank ^= 1
        state.trial = Measurement()
        return coefs, lut_from_coefs(coefs, orders)

    def end(self, chain, end, cause=Cause.NONE):
        """Count the job's end and apply the reject, rollback and freeze rules."""
        state = self.chains[chain]
        state.jobs += 1
        state.last_end = end
        if end == End.UPDATE:
            state.updates += 1
            state.rejects = 0
        elif end == End.REJECT:
            state.reject_total += 1
            state.last_cause = cause
            state.rejects += 1
            if cause != Cause.ROLLBACK:
                self.rollback(chain)
            if state.rejects >= REJECT_LIMIT:
                state.frozen = True
                state.freeze_irq = True
                self.rollback(chain)
        elif end == End.ABORT:
            state.aborts += 1
            self.rollback(chain)
        elif end == End.REFUSED:
            self.rollback(chain)
