"""Reference of the coefficient manager's decisions and arithmetic, in NumPy float32."""

import math

import numpy as np

F32 = np.float32
ONE_DB = F32(1.2589254)
TWO_DB = F32(1.5848932)
NINE = F32(9.0)
MAX_COEFS = 24
TRIAL_LIMIT = 8
BASELINE_LIMIT = 8
SCATTER = F32(0.2)
# s of the variance term for cap_len 0, 1 and 2 or 3
LENGTH_SCALE = (F32(1.0), F32(0.5), F32(0.25), F32(0.25))
FREEZE_REJECTS = 3
BRANCHES = 8
MEM_BRANCHES = 4
ENTRIES = 64

# Ends and causes as numbered in the package
END_UPDATE, END_REJECT, END_MEASURE, END_HOLD, END_ABORT, END_REFUSED = range(6)
CAUSE_NONE, CAUSE_CAPTURE, CAUSE_CONFIDENCE, CAUSE_DELAY_STEP, CAUSE_PIVOT, CAUSE_ROLLBACK = range(6)


def bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def from_bits(word):
    return np.array(word & 0xFFFFFFFF, dtype=np.uint32).view(np.float32)[()]


def ftz(value):
    """Denormals read and written as a zero of their sign."""
    value = F32(value)
    if value != 0 and abs(value) < F32(2.0**-126):
        return F32(math.copysign(0.0, float(value)))
    return value


def fmul(a, b):
    with np.errstate(all="ignore"):
        return ftz(F32(ftz(a) * ftz(b)))


def fadd(a, b):
    with np.errstate(all="ignore"):
        return ftz(F32(ftz(a) + ftz(b)))


def canonical(word):
    """NaNs compare as the quiet NaN the units produce."""
    value = from_bits(word)
    return 0x7FC00000 if np.isnan(value) else word


def inverse(k):
    return F32(1.0) / F32(k)


def inverse_sq(k):
    inv = inverse(k)
    return fmul(inv, inv)


def capture_variance(level, sigma, cap_len, scatter):
    q = fmul(level, scatter)
    w = fmul(q, LENGTH_SCALE[cap_len])
    return fadd(fmul(q, w), fmul(sigma, sigma))


def f2i16(value):
    value = float(value)
    if math.isnan(value):
        return 0
    rounded = np.rint(value)
    return int(max(-32768, min(32767, rounded)))


class Chain:
    """Adaptation state of one chain."""

    def __init__(self, bank=0):
        self.frozen = False
        self.hold = False
        self.base = None  # (S, V, k)
        self.base_mean = F32(0)
        self.trial = None  # (S, V, k) while an update is on air
        self.meas = None  # (x, v)
        self.active_bank = bank
        self.good_bank = bank
        self.good = [(F32(1.0), F32(0.0))] + [(F32(0.0), F32(0.0))] * (MAX_COEFS - 1)
        self.trial_coefs = None
        self.rejects = 0
        self.last_cause = CAUSE_NONE
        self.last_end = END_UPDATE
        self.jobs = 0
        self.updates = 0
        self.reject_total = 0
        self.aborts = 0
        self.nmse = F32(0)

    def enable(self, bank):
        self.active_bank = bank
        self.good_bank = bank
        self.base = None
        self.meas = None
        self.trial = None
        self.hold = False

    def rollback(self):
        self.trial = None
        self.active_bank = self.good_bank

    def tx_change(self):
        self.rollback()
        self.base = None
        self.meas = None
        self.hold = False

    def pa_fault(self):
        self.rollback()
        self.base = None
        self.meas = None
        self.hold = False

    def unfreeze(self):
        self.frozen = False
        self.rejects = 0

    def clear(self):
        """Mode change of the pair: reset banks, baseline and identity coefficients, with
        the rejects, the freeze, the counters and the last NMSE kept."""
        self.base = None
        self.base_mean = F32(0)
        self.meas = None
        self.trial = None
        self.trial_coefs = None
        self.hold = False
        self.active_bank = 0
        self.good_bank = 0
        self.good = [(F32(1.0), F32(0.0))] + [(F32(0.0), F32(0.0))] * (MAX_COEFS - 1)

    def judge(self, x, sigma, cap_len, scatter):
        """Step 3. Returns (end, cause, rollback) when the job ends here, or None to go on."""
        x = F32(x)
        sigma = F32(sigma)
        scatter = F32(scatter)
        if not (np.isfinite(x) and np.isfinite(sigma)):
            return END_REJECT, CAUSE_CAPTURE, True
        if self.base is None:
            v = capture_variance(x, sigma, cap_len, scatter)
            if self.meas is None:
                self.meas = (x, v)
                return END_MEASURE, CAUSE_NONE, False
            x1, v1 = self.meas
            if x <= fmul(ONE_DB, x1) and x1 <= fmul(ONE_DB, x):
                s = fadd(x1, x)
                self.base = (s, fadd(v1, v), 2)
                self.base_mean = fmul(s, inverse(2))
                self.meas = None
                return None
            self.meas = (x, v)
            return END_MEASURE, CAUSE_NONE, False
        bs, bv, bk = self.base
        mean_b = fmul(bs, inverse(bk))
        var_b = fmul(bv, inverse_sq(bk))
        v = capture_variance(x, sigma, cap_len, scatter)
        if self.trial is None:
            # A capture that disagrees with the baseline starts a new one
            vb = capture_variance(mean_b, sigma, cap_len, scatter)
            e = fadd(x, -mean_b)
            if fmul(e, e) > fmul(fadd(vb, var_b), NINE):
                self.base = None
                self.meas = (x, v)
                return END_MEASURE, CAUSE_NONE, False
            if bk < BASELINE_LIMIT:
                bs, bv, bk = fadd(x, bs), fadd(v, bv), bk + 1
                self.base = (bs, bv, bk)
                self.base_mean = fmul(bs, inverse(bk))
            return None
        ts, tv, tk = self.trial
        ts, tv, tk = fadd(x, ts), fadd(v, tv), tk + 1
        mean_t = fmul(ts, inverse(tk))
        var_t = fmul(tv, inverse_sq(tk))
        limit = fmul(mean_b, ONE_DB)
        spread = fadd(var_t, fmul(var_b, TWO_DB))
        diff = fadd(mean_t, -limit)
        wide = fmul(diff, diff) > fmul(spread, NINE)
        if diff > 0 and wide:
            return END_REJECT, CAUSE_ROLLBACK, True
        if diff < 0 and wide:
            self.good = self.trial_coefs
            self.good_bank = self.active_bank
            self.trial = None
            self.trial_coefs = None
            self.base = (ts, tv, tk)
            self.base_mean = mean_t
            return None
        if tk < TRIAL_LIMIT:
            self.trial = (ts, tv, tk)
            return END_HOLD, CAUSE_NONE, False
        self.hold = bk >= BASELINE_LIMIT
        return END_HOLD, CAUSE_NONE, True

    def end(self, end, cause, rollback):
        self.jobs += 1
        self.last_end = end
        if rollback:
            self.rollback()
        if end == END_UPDATE:
            self.updates += 1
            self.rejects = 0
        elif end == END_REJECT:
            self.reject_total += 1
            self.last_cause = cause
            self.rejects += 1
            if self.rejects == FREEZE_REJECTS:
                self.frozen = True
                self.rollback()
        elif end == END_ABORT:
            self.aborts += 1

    def update(self, mu, delta):
        """Step 5: the damped set, which goes on trial in the other bank."""
        step = F32(mu) / F32(128)
        coefs = []
        for index in range(MAX_COEFS):
            if index < len(delta):
                c_re, c_im = self.good[index]
                d_re, d_im = delta[index]
                coefs.append((fadd(fmul(step, d_re), c_re), fadd(fmul(step, d_im), c_im)))
            else:
                coefs.append((F32(0), F32(0)))
        return coefs

    def swap(self, coefs):
        self.trial_coefs = coefs
        self.trial = (F32(0), F32(0), 0)
        self.active_bank = 1 - self.good_bank


def lut_entries(coefs, orders):
    """All 8 x 64 entries by Horner's rule, {(branch, entry): (i, q)}."""
    table = {}
    base = 0
    for branch in range(BRANCHES):
        order = orders[branch]
        cross = branch >= MEM_BRANCHES
        for m in range(ENTRIES):
            r = F32(m) / F32(64)
            entry = []
            for rail in range(2):
                if order == 0:
                    entry.append(0)
                    continue
                # memory c_0 .. c_(K-1), cross c_1 .. c_K, both at base .. base + K - 1
                acc = coefs[base + order - 1][rail]
                for k in range(order - 2, -1, -1):
                    acc = fadd(fmul(acc, r), coefs[base + k][rail])
                if cross:
                    acc = fmul(acc, r)
                entry.append(f2i16(fmul(acc, F32(16384))))
            table[(branch, m)] = tuple(entry)
        base += order
    return table
