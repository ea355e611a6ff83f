"""Adaptation engine: exact basis and Gram, float conversion, and float64 references of the float part."""

from dataclasses import dataclass

import numpy as np

from .fixed import isqrt, rnd

MAX_COEFS = 24
MEMORY_BRANCHES = 4
BRANCHES = 8
MAG_MAX = 32767
GRAM_LANES = 16
STEP_BOUND_FACTOR = 4 * 2.0**-24
B_ALLOWANCE_FACTOR = 2.0**-20


@dataclass
class Layout:
    order: tuple = (1, 0, 0, 0, 0, 0, 0, 0)
    cross_d: tuple = (0, 0, 0, 0)
    cross_e: tuple = (0, 0, 0, 0)

    def coefficients(self):
        """(branch, power, sample delay, envelope delay) of every coefficient index."""
        entries = []
        for branch in range(BRANCHES):
            count = int(self.order[branch])
            if branch < MEMORY_BRANCHES:
                powers = range(count)
                delay = envelope = branch
            else:
                powers = range(1, count + 1)
                delay = int(self.cross_d[branch - MEMORY_BRANCHES])
                envelope = int(self.cross_e[branch - MEMORY_BRANCHES])
            entries.extend((branch, k, delay, envelope) for k in powers)
        return entries

    @property
    def size(self):
        return sum(int(k) for k in self.order)


# IEEE single helpers


def f32(value):
    return np.float32(value)


def bits_of(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def from_bits(bits):
    return np.array(int(bits) & 0xFFFFFFFF, dtype=np.uint32).view(np.float32)[()]


def i2f(value):
    """48-bit signed integers to single, round to nearest even (int64 to float64 is exact)."""
    return np.asarray(value, dtype=np.int64).astype(np.float64).astype(np.float32)


# Basis and Gram


def delayed(rail, delay):
    """rail[s - delay], zero before the stream."""
    rail = np.asarray(rail, dtype=np.int64)
    if delay == 0:
        return rail
    return np.concatenate([np.zeros(delay, dtype=np.int64), rail[:-delay]])


def powers(ua_i, ua_q, highest):
    """q_0 .. q_highest of every beat."""
    mc = np.minimum(isqrt(np.asarray(ua_i, dtype=np.int64) ** 2 + np.asarray(ua_q, dtype=np.int64) ** 2),
                    MAG_MAX)
    table = [np.full(len(mc), 32768, dtype=np.int64)]
    for _ in range(highest):
        table.append(rnd(table[-1] * mc, 15))
    return table


def basis(stream, layout):
    """phi of every coefficient and beat, as two int64 arrays (beats x M)."""
    ua_i = np.asarray(stream["u_i"], dtype=np.int64)
    ua_q = np.asarray(stream["u_q"], dtype=np.int64)
    coefficients = layout.coefficients()
    table = powers(ua_i, ua_q, max([k for _, k, _, _ in coefficients] + [0]))
    phi_i = np.zeros((len(ua_i), len(coefficients)), dtype=np.int64)
    phi_q = np.zeros_like(phi_i)
    for index, (_, k, delay, envelope) in enumerate(coefficients):
        q = delayed(table[k], envelope)
        phi_i[:, index] = rnd(delayed(ua_i, delay) * q, 15)
        phi_q[:, index] = rnd(delayed(ua_q, delay) * q, 15)
    return phi_i, phi_q


def conj_dot(a_i, a_q, b_i, b_q):
    """sum conj(a) * b over the rows, exact, for matrices or vectors."""
    re = a_i.T @ b_i + a_q.T @ b_q
    im = a_i.T @ b_q - a_q.T @ b_i
    return re, im


@dataclass
class Gram:
    a_re: np.ndarray
    a_im: np.ndarray
    u_re: np.ndarray
    u_im: np.ndarray
    y_re: np.ndarray
    y_im: np.ndarray


def gram(stream, layout):
    """A (full Hermitian), U and Y over the terms of the stream, exact int64."""
    term = np.asarray(stream["term"], dtype=bool)
    phi_i, phi_q = basis(stream, layout)
    phi_i, phi_q = phi_i[term], phi_q[term]
    ua_i = np.asarray(stream["u_i"], dtype=np.int64)[term]
    ua_q = np.asarray(stream["u_q"], dtype=np.int64)[term]
    y_i = np.asarray(stream["y_i"], dtype=np.int64)[term]
    y_q = np.asarray(stream["y_q"], dtype=np.int64)[term]
    a_re, a_im = conj_dot(phi_i, phi_q, phi_i, phi_q)
    u_re, u_im = conj_dot(phi_i, phi_q, ua_i, ua_q)
    y_re, y_im = conj_dot(phi_i, phi_q, y_i, y_q)
    return Gram(a_re, a_im, u_re, u_im, y_re, y_im)


def gram_cycles_per_beat(size):
    entries = size * (size + 1) // 2 + 2 * size
    return -(-entries // GRAM_LANES)


# Normalization


def shared_exponent(g):
    upper = np.triu_indices(g.a_re.shape[0])
    parts = [g.a_re[upper], g.a_im[upper], g.u_re, g.u_im, g.y_re, g.y_im]
    largest = max(int(np.abs(p).max()) if p.size else 0 for p in parts)
    return largest.bit_length() - 1 if largest else 0


@dataclass
class Normalized:
    exponent: int
    a: np.ndarray
    u: np.ndarray
    y: np.ndarray


def normalize(g):
    """A', U' and Y' as complex float64 arrays holding exact single values."""
    exponent = shared_exponent(g)

    def scaled(part):
        return np.ldexp(i2f(part).astype(np.float64), -exponent)

    a = scaled(g.a_re) + 1j * scaled(g.a_im)
    u = scaled(g.u_re) + 1j * scaled(g.u_im)
    y = scaled(g.y_re) + 1j * scaled(g.y_im)
    return Normalized(exponent, a, u, y)


# NMSE task


@dataclass
class Nmse:
    gain: complex
    rho: float
    ratio: float
    nmse: float
    sigma: float


def nmse_task(syu_re, syu_im, suu, syy, count, noise_power):
    with np.errstate(all="ignore"):
        fuu, fyy, fcount = np.float64(suu), np.float64(syy), np.float64(count)
        fyu = complex(syu_re, syu_im)
        gain = fyu / fuu if fuu else complex(np.nan, np.nan)
        rho = abs(fyu) ** 2 / (fyy * fuu) if fyy * fuu else np.nan
        ratio = float(noise_power) * fcount / fyy if fyy else np.inf
        nmse = max(1.0 - rho - ratio, 0.0) if np.isfinite(rho) and np.isfinite(ratio) else np.nan
        sigma = np.sqrt(ratio * (ratio + 2.0 * nmse) / fcount) if fcount else np.inf
    return Nmse(gain, rho, ratio, nmse, sigma)


def within_gain_bound(seen, expected):
    return abs(seen - expected) <= 2.0**-16 * abs(expected)


def within_nmse_bound(seen, expected):
    return abs(seen - expected) <= 2.0**-20 + 2.0**-16 * abs(expected)


# Pivot test and step


def factor_columns(matrix):
    """d_j of the column-by-column factorization, stopping at the first non-positive or non-finite d_j."""
    size = matrix.shape[0]
    lower = np.zeros_like(matrix)
    pivots = []
    for j in range(size):
        d = (matrix[j, j] - np.sum(np.abs(lower[j, :j]) ** 2)).real
        pivots.append(d)
        if not np.isfinite(d) or d <= 0:
            break
        lower[j, j] = np.sqrt(d)
        for i in range(j + 1, size):
            lower[i, j] = (matrix[i, j] - np.sum(lower[i, :j] * np.conj(lower[j, :j]))) / lower[j, j]
    return pivots


def pivot_test(a, tau):
    """Index of the first failing column of A', or None, and every d_j relative to amax."""
    with np.errstate(all="ignore"):
        amax = float(np.max(np.diag(a).real)) if a.size else 0.0
        pivots = factor_columns(a)
        for j, d in enumerate(pivots):
            if not (np.isfinite(d) and d > 0 and d >= tau * amax):
                return j, [p / amax if amax else np.nan for p in pivots]
    return None, [p / amax for p in pivots]


@dataclass
class Step:
    delta: np.ndarray
    kappa: float
    bound: float
    b: np.ndarray
    b_allowance: float


def step(norm, gain, lam):
    """float64 solution of (A' + lambda amax I) delta = U' - Y' / G, with the two terms of its error bound.

    bound covers the factorization and b_allowance the rounding of b in single precision, which
    matters when U' - g Y' cancels because y is close to G ua.
    """
    a = norm.a
    size = a.shape[0]
    amax = float(np.max(np.diag(a).real))
    inverse_gain = np.conj(gain) / (abs(gain) ** 2)
    b = norm.u - inverse_gain * norm.y
    regular = a + lam * amax * np.eye(size)
    delta = np.linalg.solve(regular, b)
    kappa = float(np.linalg.cond(regular))
    bound = STEP_BOUND_FACTOR * size * kappa * float(np.linalg.norm(delta))
    inverse_norm = 1.0 / float(np.linalg.svd(regular, compute_uv=False)[-1])
    magnitude = float(np.linalg.norm(norm.u)) + abs(inverse_gain) * float(np.linalg.norm(norm.y))
    b_allowance = B_ALLOWANCE_FACTOR * inverse_norm * magnitude
    return Step(delta, kappa, bound, b, b_allowance)


def step_error(seen, expected):
    """Euclidean norm of the difference over all real and imaginary parts."""
    return float(np.linalg.norm(np.asarray(seen) - np.asarray(expected)))
