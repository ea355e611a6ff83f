#!/usr/bin/env python3
"""Capture-to-capture scatter of the corrected NMSE of one LUT bank, through the model of the closed loop."""

import argparse
import json
import sys
import time
import zlib
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "tests"))

from cases import adapt_two_carrier as case  # noqa: E402
from mtp_model import Schedule, align, cfr, coef, engine, observation, pa, stimulus  # noqa: E402

# Loop and judging settings of the noisy review cases
SNR_DB = 30.0
DRIVE_RMS = 5450.0
LAG_RANGE = 368
LOOP_LAG = 344
BASELINE_SIGMAS = 12.0
SIGMA_SAMPLES = 8192
ADAPT_CYCLES = 3
MODEL_FIRST = 12_000
MODEL_SPAN = 120_000
MODEL_STROBES = 24_000
SETTLE_SAMPLES = 12_000

# Measurement
SLOTS = 4
WINDOWS = 64
DRAWS = 4
LENGTHS = (2048, 8192)
SEEDS = (72, 172)
HELD_PHASES = tuple(range(-1, 7))
EXTRA_DELAY = 0.0
BANK_LEVELS = {"identity": None, "base": 0.0, "worse_0.5dB": 0.5, "worse_2dB": 2.0, "better_3dB": -3.0,
               "base_40sigma": None}
# Baselines of the noise table, with the bank's level in units of 2 r / sqrt(count) of one
# 8,192-sample capture at the floor
NOISE_BANKS = {"identity": "identity", "base": "12 sigma", "base_40sigma": "40 sigma"}
HIGH_SIGMAS = 40.0
MEAN_LIMIT = 10**0.1
VARIANCE_WEIGHT = 10**0.2
MAX_TRIAL = 8


# Waveform and chain

def carriers(seed, slots=SLOTS):
    return [case.slot(seed + index, c.bw_class, c.modulation, slots * case.SYMBOLS)
            for index, c in enumerate(case.LAYOUT)]


def run_chain(waveform, coefs, strobes=None):
    """Predistorter input z (complex, integer valued) and clean PA output with coefs in the bank on air."""
    if strobes is not None:
        waveform = [c[:strobes] for c in waveform]
    table = coef.lut_from_coefs(coefs, case.ORDERS)
    lut = np.stack([table, table])
    chain = cfr.run_chain_cfr(waveform, Schedule.fixed(case.config()), np.stack([np.zeros(255), case.pulse()]),
                              lut=lut).chain
    z = np.asarray(chain.z_i, dtype=np.int64) + 1j * np.asarray(chain.z_q, dtype=np.int64)
    dac = np.asarray(chain.dac_i, dtype=float) + 1j * np.asarray(chain.dac_q, dtype=float)
    return z, pa.apply(dac / pa.INPUT_SCALE)


# Bank placement, as the review cases do it

def zero_delay_nmse(z, clean, first=MODEL_FIRST, span=MODEL_SPAN):
    u = z[first : first + span]
    y = clean[first : first + span]
    return 1.0 - abs(np.vdot(u, y)) ** 2 / (np.vdot(y, y).real * np.vdot(u, u).real), float(np.mean(abs(y) ** 2))


def adapted_set(waveform):
    layout = engine.Layout(order=case.ORDERS)
    coefs = coef.identity_set()
    for cycle in range(ADAPT_CYCLES):
        z, clean = run_chain(waveform, coefs, MODEL_STROBES)
        first = MODEL_FIRST + 4096 * cycle
        code_i, code_q = pa.to_feedback(clean[first : first + 2048])
        u = z[first : first + 2048]
        stream = dict(u_i=u.real.astype(np.int64), u_q=u.imag.astype(np.int64), y_i=code_i << 2, y_q=code_q << 2,
                      term=np.arange(2048) >= 4)
        y = (code_i + 1j * code_q) * 4
        gain = np.vdot(u, y) / np.vdot(u, u)
        delta = engine.step(engine.normalize(engine.gram(stream, layout)), gain,
                            float(coef.from_bits(case.LAMBDA))).delta
        coefs = coef.damped_update(coefs, np.stack([delta.real, delta.imag], axis=1), 128, sum(case.ORDERS))
    return coefs


def blend(adapted, weight):
    identity = coef.identity_set().astype(np.float64)
    return (identity + weight * (adapted.astype(np.float64) - identity)).astype(np.float32)


def model_nmse(waveform, coefs):
    return zero_delay_nmse(*run_chain(waveform, coefs, MODEL_STROBES))


def weight_for(waveform, adapted, target, low=0.0, high=1.0):
    for _ in range(14):
        middle = (low + high) / 2
        if model_nmse(waveform, blend(adapted, middle))[0] > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def noise_codes():
    """Noise power of the loop in 14-bit codes squared per complex sample."""
    return (pa.FEEDBACK_SCALE * DRIVE_RMS / pa.INPUT_SCALE) ** 2 * 10 ** (-SNR_DB / 10)


def loop_noise(rng, count):
    return np.sqrt(noise_codes() / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def place_banks(seed):
    """Coefficient sets of every bank level, with their zero-delay model NMSE and the weights."""
    waveform = carriers(seed)
    adapted = adapted_set(waveform)
    identity_nmse, power = model_nmse(waveform, coef.identity_set())
    adapted_nmse, _ = model_nmse(waveform, adapted)
    ratio = 16 * noise_codes() / (16 * pa.FEEDBACK_SCALE**2 * power)
    sigma = 2 * ratio / np.sqrt(SIGMA_SAMPLES - 7 - LOOP_LAG)
    target = BASELINE_SIGMAS * sigma
    base_weight = weight_for(waveform, adapted, target)
    base_nmse = model_nmse(waveform, blend(adapted, base_weight))[0]
    banks = {}
    for name, level in BANK_LEVELS.items():
        if name == "base_40sigma":
            weight = weight_for(waveform, adapted, HIGH_SIGMAS * sigma, high=base_weight)
        elif level is None:
            weight = 0.0
        elif level == 0.0:
            weight = base_weight
        elif level > 0:
            weight = weight_for(waveform, adapted, base_nmse * 10 ** (level / 10), high=base_weight)
        else:
            weight = weight_for(waveform, adapted, base_nmse * 10 ** (level / 10), low=base_weight)
        coefs = blend(adapted, weight)
        banks[name] = dict(weight=weight, coefs=coefs, model_nmse=model_nmse(waveform, coefs)[0])
    return dict(ratio=ratio, sigma=sigma, target=target, identity_nmse=identity_nmse, adapted_nmse=adapted_nmse,
                power=power, banks=banks)


# Captures

def window_starts(total, length, count=WINDOWS):
    last = total - length - 16
    return np.linspace(SETTLE_SAMPLES + LOOP_LAG, last, count).astype(np.int64)


def capture(z, scaled, start, length, noise=None, dropped=None):
    """Capture of the window from start, as the alignment unit reads it from the memory words."""
    u = z[start : start + length]
    feedback = scaled[start - LOOP_LAG : start - LOOP_LAG + length]
    if noise is not None:
        feedback = feedback + noise
    raw_i = np.clip(np.round(feedback.real), pa.FEEDBACK_MIN, pa.FEEDBACK_MAX).astype(np.int64)
    raw_q = np.clip(np.round(feedback.imag), pa.FEEDBACK_MIN, pa.FEEDBACK_MAX).astype(np.int64)
    if dropped is None:
        dropped = np.zeros(length, dtype=bool)
    fb_words, _ = observation.feedback_words(raw_i, raw_q, dropped, raw_i, raw_q)
    ref_words = ((u.imag.astype(np.int64) & 0xFFFF) << 16) | (u.real.astype(np.int64) & 0xFFFF)
    return align.unpack_capture(ref_words, fb_words)


def sums_row(sums):
    return [sums["syu_re"], sums["syu_im"], sums["suu"], sums["syy"], sums["count"]]


def start_energy(cap, lag, phase):
    """Sum of |ua_p|^2 over the terms of the start window."""
    n = np.arange(align.START_FIRST, align.START_FIRST + align.WINDOW)
    keep = ~cap.marked[n + lag]
    ua_i, ua_q = align.farrow(cap, phase, align.START_FIRST, align.WINDOW)
    return int(np.where(keep, ua_i * ua_i + ua_q * ua_q, 0).sum())


def normalized_fine_search(cap, lag):
    """The two-pass fine search with P(F(p)) divided by the start window's energy of ua_p.

    The ratios are compared by cross multiplication, as hardware would, with the lowest p on a tie.
    """
    def best(phases):
        scores = [(align.fine_power(cap, lag, p), start_energy(cap, lag, p)) for p in phases]
        pick = 0
        for index, (power, energy) in enumerate(scores):
            if power * scores[pick][1] > scores[pick][0] * energy:
                pick = index
        return phases[pick]

    coarse = best([align.PHASE_MIN + 4 * k for k in range(align.LANES)])
    return best([p for p in range(coarse - 8, coarse + 8) if align.PHASE_MIN <= p <= align.PHASE_MAX])


def release_fine_search(cap, lag):
    """The fine search of release 1.0: the largest P(F(p)), the lowest p on a tie.

    Kept here because the model's own fine search may change, and the scatter of the release is
    what we measure against.
    """
    first = [align.PHASE_MIN + 4 * k for k in range(align.LANES)]
    coarse = first[align.peak_index([align.fine_power(cap, lag, p) for p in first])]
    second = [p for p in range(coarse - 8, coarse + 8) if align.PHASE_MIN <= p <= align.PHASE_MAX]
    return second[align.peak_index([align.fine_power(cap, lag, p) for p in second])]


def coarse(cap):
    """(lag, lag_end, conf, cause) of the two coarse windows."""
    lags = align.effective_range(LAG_RANGE)
    lag, conf, _ = align.coarse_search(cap, align.START_FIRST, lags)
    if conf < case.CONF_THRESHOLD:
        return lag, 0, conf, align.CAUSE_CONFIDENCE
    lag_end, conf_end, _ = align.coarse_search(cap, len(cap) - align.END_MARGIN, lags)
    if conf_end < case.CONF_THRESHOLD:
        return lag, lag_end, conf, align.CAUSE_CONFIDENCE
    if abs(lag_end - lag) > align.STEP_TOLERANCE:
        return lag, lag_end, conf, align.CAUSE_DELAY_STEP
    return lag, lag_end, conf, align.CAUSE_NONE


def measure(cap):
    """Release alignment (lag, lag_end, phase, conf, cause and sums), the sums at every held phase, and
    the normalized search's phase with its sums."""
    lag, lag_end, conf, cause = coarse(cap)
    if cause != align.CAUSE_NONE:
        raise ValueError(f"a capture fails alignment with cause {cause}")
    phase = release_fine_search(cap, lag)
    free = [lag, lag_end, phase, conf, cause] + sums_row(align.final_pass(cap, lag, phase)[0])
    held = [sums_row(align.final_pass(cap, LOOP_LAG, p)[0]) for p in HELD_PHASES]
    phase = normalized_fine_search(cap, lag)
    norm = [phase] + sums_row(align.final_pass(cap, lag, phase)[0])
    return free, held, norm


def noise_floor(rng):
    """ADAPT_NOISE_POWER as the review cases measure it, from one capture of the noise alone."""
    noise = loop_noise(rng, SIGMA_SAMPLES)
    i = np.clip(np.round(noise.real), pa.FEEDBACK_MIN, pa.FEEDBACK_MAX).astype(np.int64) << 2
    q = np.clip(np.round(noise.imag), pa.FEEDBACK_MIN, pa.FEEDBACK_MAX).astype(np.int64) << 2
    return float(np.float32(np.sum(i * i + q * q) / SIGMA_SAMPLES))


def bank_job(args):
    """Every capture of one bank of one waveform: free and held alignment, with and without noise."""
    seed, name, coefs = args
    started = time.time()
    waveform = carriers(seed)
    z, clean = run_chain(waveform, coefs)
    if EXTRA_DELAY:
        clean = align.fractional_delay(clean, EXTRA_DELAY)
    scaled = clean * pa.FEEDBACK_SCALE
    rng = np.random.default_rng([seed, sum(name.encode())])
    out = {}
    for length in LENGTHS:
        starts = window_starts(len(z), length)
        free = np.zeros((len(starts), DRAWS + 1, 10), dtype=np.int64)
        held = np.zeros((len(starts), DRAWS + 1, len(HELD_PHASES), 5), dtype=np.int64)
        norm = np.zeros((len(starts), DRAWS + 1, 6), dtype=np.int64)
        for w, start in enumerate(starts):
            for draw in range(DRAWS + 1):
                noise = None
                if draw < DRAWS:
                    noise = loop_noise(rng, length)
                free[w, draw], held[w, draw], norm[w, draw] = measure(capture(z, scaled, start, length, noise))
        out[length] = dict(starts=starts, free=free, held=held, norm=norm)
    return seed, name, out, time.time() - started


# Statistics

def noise_ratio(rows, noise_power):
    """r and count of sums rows (..., 5)."""
    count = rows[..., 4].astype(np.float64)
    return noise_power * count / rows[..., 3].astype(np.float64), count


def nmse_of(rows, noise_power, gain=None):
    """Corrected NMSE and sigma of sums rows (..., 5), in float64 as the model's NMSE task."""
    syu = rows[..., 0].astype(np.float64) + 1j * rows[..., 1].astype(np.float64)
    suu = rows[..., 2].astype(np.float64)
    syy = rows[..., 3].astype(np.float64)
    ratio, count = noise_ratio(rows, noise_power)
    if gain is None:
        value = 1.0 - abs(syu) ** 2 / (syy * suu) - ratio
    else:
        value = (syy - 2 * (np.conj(gain) * syu).real + abs(gain) ** 2 * suu) / syy - ratio
    value = np.maximum(value, 0.0)
    return value, np.sqrt(ratio * (ratio + 2.0 * value) / count)


def release_sigma_of(rows, noise_power):
    """The NMSE task's sigma of releases 1.0 and 1.1, 2 r / sqrt(count)."""
    ratio, count = noise_ratio(rows, noise_power)
    return 2.0 * ratio / np.sqrt(count)


def search_view(run, search):
    """(sums rows, phases) of every capture for the design's fine search or the normalized one."""
    if search == "current":
        return run["free"][..., 5:10], run["free"][..., 2]
    return run["norm"][..., 1:6], run["norm"][..., 0]


def summarize(run, noise_power, search):
    """Variance parts of x for one bank, capture length and fine search."""
    rows, phases = search_view(run, search)
    noisy = slice(0, DRAWS)
    x, sigma = nmse_of(rows[:, noisy], noise_power)
    x_clean, _ = nmse_of(rows[:, DRAWS], 0.0)
    lags = run["free"][:, noisy, 0]
    lag_ends = run["free"][:, noisy, 1]
    reference = int(phases[0, 0])
    column = HELD_PHASES.index(reference)
    held = run["held"]
    x_held, sigma_held = nmse_of(held[:, noisy, column], noise_power)
    x_clean_held, _ = nmse_of(held[:, DRAWS, column], 0.0)
    clean_rows = held[:, DRAWS, column]
    gain = (clean_rows[:, 0].sum() + 1j * clean_rows[:, 1].sum()) / clean_rows[:, 2].sum()
    x_gain, _ = nmse_of(held[:, noisy, column], noise_power, gain)
    mean = float(x.mean())

    def part(variance):
        return dict(variance=float(variance), rsd=float(np.sqrt(max(variance, 0.0)) / mean))

    total = float(np.var(x, ddof=1))
    held_total = float(np.var(x_held, ddof=1))
    parts = {
        "total": part(total),
        "feedback noise (total minus noise off)": part(total - np.var(x_clean, ddof=1)),
        "feedback noise, alignment held (within window)": part(np.mean(np.var(x_held, axis=1, ddof=1))),
        "feedback noise with phase changes (within window)": part(np.mean(np.var(x, axis=1, ddof=1))),
        "sigma^2 of the NMSE task (mean)": part(np.mean(sigma**2)),
        "fine phase (total minus phase held)": part(total - held_total),
        "coarse lag (total minus lag held)": part(0.0),
        "gain estimate (true gain minus estimate, held)": part(np.var(x_gain, ddof=1) - held_total),
        "window content (noise off, alignment held)": part(np.var(x_clean_held, ddof=1)),
        "phase held, noise on": part(held_total),
        "noise off, alignment free": part(np.var(x_clean, ddof=1)),
    }
    ratio, counts = noise_ratio(held[:, noisy, column], noise_power)
    noise_model = float(np.mean((ratio**2 + 2 * ratio * x_held) / counts))
    noise_held = float(np.mean(np.var(x_held, axis=1, ddof=1)))
    release_sigma = release_sigma_of(held[:, noisy, column], noise_power)
    noise = dict(ratio=float(ratio.mean()), noise_rsd=float(np.sqrt(noise_held) / x_held.mean()),
                 sigma_rsd=float(np.sqrt(np.mean(sigma_held**2)) / x_held.mean()),
                 release_rsd=float(np.sqrt(np.mean(release_sigma**2)) / x_held.mean()),
                 noise_over_sigma=noise_held / float(np.mean(sigma_held**2)),
                 noise_over_release=noise_held / float(np.mean(release_sigma**2)))
    excess = max(held_total - float(np.mean(sigma_held**2)), 0.0)
    by_phase = {int(p): dict(captures=int((phases[:, noisy] == p).sum()), mean=float(x[phases[:, noisy] == p].mean()))
                for p in np.unique(phases[:, noisy])}
    at_phase = {int(p): float(nmse_of(held[:, DRAWS, k], 0.0)[0].mean()) for k, p in enumerate(HELD_PHASES)}
    return dict(mean=mean, mean_held=float(x_held.mean()), rms_sigma=float(np.sqrt(np.mean(sigma**2))),
                reference_phase=reference, parts=parts, by_phase=by_phase, clean_mean_at_phase=at_phase,
                lags_other=int((lags != LOOP_LAG).sum()), lag_ends_other=int((lag_ends != LOOP_LAG).sum()),
                excess_rsd_held=float(np.sqrt(excess) / x_held.mean()),
                noise_against_model=noise_held / noise_model, noise=noise,
                excess_rsd_free=float(np.sqrt(max(total - float(np.mean(sigma**2)), 0.0)) / mean))


# Gap between the zero-delay model NMSE and the measured NMSE

def float_nmse(u, y):
    return 1.0 - abs(np.vdot(u, y)) ** 2 / (np.vdot(y, y).real * np.vdot(u, u).real)


def gap_steps(seed, coefs, phases, length=8192, windows=16):
    """Mean NMSE over capture windows for each step from the zero-delay model to the noise-free capture."""
    waveform = carriers(seed)
    z, clean = run_chain(waveform, coefs)
    starts = window_starts(len(z), length, WINDOWS)
    picks = np.linspace(0, WINDOWS - 1, windows).astype(int)
    steps = {name: [] for name in ("zero delay, float", "ideal delay p/64, float", "Farrow at p, float y",
                                   "Farrow at p, 14-bit y", "capture words, NMSE task")}
    margin = 256
    for start, phase in zip(starts[picks], np.asarray(phases)[picks]):
        first = start + 4
        last = start + length - 4 - LOOP_LAG
        n = np.arange(first, last + 1)
        u = z[n]
        y = clean[n]
        steps["zero delay, float"].append(float_nmse(u, y))
        moved = align.fractional_delay(z[first - margin : last + 1 + margin], phase / 64)[margin:-margin]
        steps["ideal delay p/64, float"].append(float_nmse(moved, y))
        ua = (align.farrow_rail(z.real.astype(np.int64), phase, first, len(n))
              + 1j * align.farrow_rail(z.imag.astype(np.int64), phase, first, len(n)))
        steps["Farrow at p, float y"].append(float_nmse(ua, y))
        code_i, code_q = pa.to_feedback(y)
        steps["Farrow at p, 14-bit y"].append(float_nmse(ua, code_i + 1j * code_q))
        sums = align.final_pass(capture(z, clean * pa.FEEDBACK_SCALE, start, length), LOOP_LAG, phase)[0]
        steps["capture words, NMSE task"].append(
            engine.nmse_task(sums["syu_re"], sums["syu_im"], sums["suu"], sums["syy"], sums["count"], 0.0).nmse)
    scan = {}
    span = z[MODEL_FIRST - margin : MODEL_FIRST + MODEL_SPAN + margin]
    for phase in range(-2, 8):
        moved = align.fractional_delay(span, phase / 64)[margin:-margin]
        scan[phase] = float_nmse(moved, clean[MODEL_FIRST : MODEL_FIRST + MODEL_SPAN])
    return {name: float(np.mean(values)) for name, values in steps.items()}, scan


# Judge

def judge_pool(run, noise_power):
    pool = {}
    for search in ("current", "normalized"):
        rows, phases = search_view(run, search)
        pool[f"x_{search}"], pool[f"s_{search}"] = nmse_of(rows[:, :DRAWS], noise_power)
        pool[f"n_{search}"] = rows[:, :DRAWS, 4].astype(np.float64)
        pool[f"phase_{search}"] = phases[:, :DRAWS]
    pool["x_held"], pool["s_held"] = nmse_of(run["held"][:, :DRAWS], noise_power)
    pool["n_held"] = run["held"][:, :DRAWS, :, 4].astype(np.float64)
    return pool


def capture_variance(x, sigma, count, model, c1, length):
    """Variance of one capture as the judge would form it.

    model "sigma" keeps the NMSE task's sigma and adds (c1 x)^2 / count. Model "scaled" keeps sigma
    and adds (c1 x)^2 * 2048 / length, so c1 is the relative scatter at 2,048 samples. Model
    "noise" forms (r^2 + 2 r x) / count from r, which is what the NMSE task's sigma^2 now is, and
    adds the content term of "sigma".
    """
    if model == "sigma":
        return sigma**2 + (c1 * x) ** 2 / count
    if model == "scaled":
        return sigma**2 + (c1 * x) ** 2 * 2048 / length
    ratio = np.sqrt(np.maximum(x**2 + sigma**2 * count, 0.0)) - x
    return (ratio**2 + 2 * ratio * x + (c1 * x) ** 2) / count


def judge_rates(base, trial, model, c1, base_count, search, hold, rng, length, runs=4000, max_trial=MAX_TRIAL):
    """End rates of the judge on measured captures, with a per-capture variance of the given model.

    Each run takes base_count baseline captures and up to max_trial trial captures from distinct
    windows, each with a random noise draw. With hold, every capture after the baseline's first
    is taken at that first job's phase (the lag is 344 in every capture).
    """
    windows, draws = base[f"x_{search}"].shape
    order = np.argsort(rng.random((runs, windows)), axis=1)[:, : base_count + max_trial]
    draw = rng.integers(0, draws, size=order.shape)
    wb, db = order[:, :base_count], draw[:, :base_count]
    wt, dt = order[:, base_count:], draw[:, base_count:]

    def take(pool, w, d, name):
        return [pool[f"{kind}_{name}"][w, d] for kind in ("x", "s", "n")]

    xb, sb, nb = take(base, wb, db, search)
    xt, st, nt = take(trial, wt, dt, search)
    if hold:
        first = base[f"phase_{search}"][wb[:, 0], db[:, 0]]
        column = np.searchsorted(HELD_PHASES, first)
        if not np.all(np.asarray(HELD_PHASES)[column] == first):
            raise ValueError("a baseline phase outside the held phases")
        held_b = [base[f"{kind}_held"][wb[:, 1:], db[:, 1:], column[:, None]] for kind in ("x", "s", "n")]
        xb, sb, nb = [np.concatenate([a[:, :1], b], axis=1) for a, b in zip((xb, sb, nb), held_b)]
        xt, st, nt = [trial[f"{kind}_held"][wt, dt, column[:, None]] for kind in ("x", "s", "n")]
    b_mean = xb.mean(axis=1)
    b_var = capture_variance(xb, sb, nb, model, c1, length).sum(axis=1) / base_count**2
    k = np.arange(1, max_trial + 1)
    t_mean = np.cumsum(xt, axis=1) / k
    t_var = np.cumsum(capture_variance(xt, st, nt, model, c1, length), axis=1) / k**2
    difference = t_mean - MEAN_LIMIT * b_mean[:, None]
    decided = difference**2 > 9 * (t_var + VARIANCE_WEIGHT * b_var[:, None])
    any_decided = decided.any(axis=1)
    at = np.where(any_decided, decided.argmax(axis=1), max_trial - 1)
    sign = difference[np.arange(runs), at]
    rollback = any_decided & (sign > 0)
    accept = any_decided & (sign < 0)
    return dict(rollback=float(rollback.mean()), accept=float(accept.mean()), hold=float((~any_decided).mean()),
                mean_trial_captures=float((at + 1).mean()), runs=runs)


JUDGE_CASES = (  # search, hold, variance model
    ("current", False, "sigma"),
    ("current", True, "sigma"),
    ("normalized", False, "sigma"),
    ("normalized", False, "noise"),
    ("normalized", True, "noise"),
)
JUDGE_C1 = (0.0, 6.0, 7.0, 8.0)
JUDGE_BASE_COUNTS = (2, 4, 8, 12, 16)
JUDGE_PAIRS = (("base", "base"), ("base", "worse_0.5dB"), ("base", "worse_2dB"), ("base", "better_3dB"),
               ("identity", "identity"))


# The release rule, the proposal and its variants, with more runs
JUDGE_FINAL = (  # search, hold, variance model, c1, kB
    ("current", False, "sigma", 0.0, 2),
    ("current", True, "sigma", 7.0, 12),
    ("normalized", False, "sigma", 7.0, 12),
    ("normalized", False, "sigma", 7.0, 16),
    ("normalized", False, "noise", 7.0, 8),
    ("normalized", False, "noise", 7.0, 12),
    ("normalized", False, "noise", 7.0, 16),
    ("normalized", False, "scaled", 0.2, 8),
    ("normalized", False, "scaled", 0.2, 12),
    ("normalized", False, "scaled", 0.2, 16),
)


def key_rng(key):
    """A generator of its own for every table cell, so a cell does not change when others are added."""
    return np.random.default_rng(zlib.crc32(key.encode()))


def judge_final(data, seeds, floors, runs):
    table = {}
    for seed in seeds:
        for length in LENGTHS:
            pools = {name: judge_pool(data[seed][name][length], floors[seed]) for name in BANK_LEVELS}
            for search, hold, model, c1, base_count in JUDGE_FINAL:
                key = (f"{seed}/{length}/{search}/{'held' if hold else 'free'}/{model}/c1={c1}"
                       f"/kB={base_count}/kT={MAX_TRIAL}")
                rng = key_rng(key)
                table[key] = {f"{first}>{second}": judge_rates(pools[first], pools[second], model, c1, base_count,
                                                               search, hold, rng, length, runs)
                              for first, second in JUDGE_PAIRS}
    return table


def judge_table(data, seeds, floors, runs, max_trial=MAX_TRIAL):
    table = {}
    for seed in seeds:
        for length in LENGTHS:
            pools = {name: judge_pool(data[seed][name][length], floors[seed]) for name in BANK_LEVELS}
            for search, hold, model in JUDGE_CASES:
                for c1 in JUDGE_C1:
                    for base_count in JUDGE_BASE_COUNTS:
                        key = (f"{seed}/{length}/{search}/{'held' if hold else 'free'}/{model}/c1={c1}"
                               f"/kB={base_count}/kT={max_trial}")
                        rng = key_rng(key)
                        table[key] = {f"{first}>{second}": judge_rates(pools[first], pools[second], model, c1,
                                                                       base_count, search, hold, rng, length,
                                                                       runs, max_trial)
                                      for first, second in JUDGE_PAIRS}
    return table


# Tables

PART_ROWS = (
    "total",
    "feedback noise (total minus noise off)",
    "feedback noise, alignment held (within window)",
    "feedback noise with phase changes (within window)",
    "sigma^2 of the NMSE task (mean)",
    "fine phase (total minus phase held)",
    "coarse lag (total minus lag held)",
    "gain estimate (true gain minus estimate, held)",
    "window content (noise off, alignment held)",
    "phase held, noise on",
)


def chosen(entry):
    return " ".join(f"{phase}:{d['captures']}" for phase, d in entry["by_phase"].items())


def markdown(summary, seeds):
    lines = []

    def row(cells):
        lines.append("| " + " | ".join(str(cell) for cell in cells) + " |")

    lines.append("\n### Sigma of the NMSE task against the feedback noise scatter\n")
    lines.append("Normalized fine search with the alignment held at the first capture's phase. The noise scatter is "
                 f"the spread of x over the {DRAWS} noise draws of each window, averaged over the windows, and each "
                 "figure is a relative standard deviation of x. The release sigma is 2 r / sqrt(count).\n")
    row(["baseline", "N", "seed", "mean x", "x / r", "noise scatter", "sigma", "release sigma",
         "noise / sigma^2", "noise / release sigma^2"])
    row(["---"] * 10)
    for name, label in NOISE_BANKS.items():
        for length in LENGTHS:
            for seed in seeds:
                c = summary["parts"][f"{seed}/{name}/{length}/normalized"]
                n = c["noise"]
                row([label, length, seed, f"{c['mean_held']:.3e}", f"{c['mean_held'] / n['ratio']:.2f}",
                     f"{100 * n['noise_rsd']:.1f}%", f"{100 * n['sigma_rsd']:.1f}%", f"{100 * n['release_rsd']:.1f}%",
                     f"{n['noise_over_sigma']:.2f}", f"{n['noise_over_release']:.2f}"])

    for search in ("current", "normalized"):
        lines.append(f"\n### Variance parts, {search} fine search\n")
        keys = [(name, length, seed) for name in ("identity", "base") for length in LENGTHS for seed in seeds]
        row(["part"] + [f"{name} {length} s{seed}" for name, length, seed in keys])
        row(["---"] * (len(keys) + 1))
        cells = [summary["parts"][f"{seed}/{name}/{length}/{search}"] for name, length, seed in keys]
        row(["mean x"] + [f"{c['mean']:.3e}" for c in cells])
        row(["phases chosen (captures)"] + [chosen(c) for c in cells])
        row(["held phase (first job)"] + [c["reference_phase"] for c in cells])
        for part in PART_ROWS:
            row([part] + [f"{c['parts'][part]['variance']:.2e} / {100 * c['parts'][part]['rsd']:.1f}%" for c in cells])
        row(["captures with lag or lag_end not 344"] + [f"{c['lags_other']} / {c['lag_ends_other']}" for c in cells])
        row(["noise held / ((r^2 + 2 r x) / count)"] + [f"{c['noise_against_model']:.2f}" for c in cells])
        row(["excess rsd over sigma, phase held"] + [f"{100 * c['excess_rsd_held']:.1f}%" for c in cells])
        row(["excess rsd over sigma, free"] + [f"{100 * c['excess_rsd_free']:.1f}%" for c in cells])

    lines.append("\n### Mean x by phase, noise off, every bank (N = 8,192)\n")
    row(["bank, seed"] + [f"p = {p}" for p in HELD_PHASES] + ["current search", "normalized search"])
    row(["---"] * (len(HELD_PHASES) + 3))
    for seed in seeds:
        for name in BANK_LEVELS:
            current = summary["parts"][f"{seed}/{name}/8192/current"]
            normalized = summary["parts"][f"{seed}/{name}/8192/normalized"]
            row([f"{name}, {seed}"] + [f"{current['clean_mean_at_phase'][p]:.3e}" for p in HELD_PHASES]
                + [f"{current['mean']:.3e} ({chosen(current)})", f"{normalized['mean']:.3e} ({chosen(normalized)})"])

    if not summary["gap"]:
        lines.append("\nNo gap steps with an extra delay.\n")
    else:
        gap_table(summary, row, lines)
    judge_tables(summary, row, lines)
    return "\n".join(lines) + "\n"


def gap_table(summary, row, lines):
    lines.append("\n### Zero-delay model against the design (N = 8,192)\n")
    names = list(next(iter(summary["gap"].values()))["steps"])
    row(["step"] + list(summary["gap"]))
    row(["---"] * (len(summary["gap"]) + 1))
    for step in names:
        row([step] + [f"{g['steps'][step]:.4e}" for g in summary["gap"].values()])
    for phase in range(-2, 8):
        row([f"ideal delay {phase}/64 over the model span"] + [f"{g['delay_scan'][phase]:.4e}"
                                                               for g in summary["gap"].values()])


def judge_tables(summary, row, lines):
    lines.append("\n### Judge, release rule and proposal (20,000 runs per cell)\n")
    lines.append("Each cell: rollback / accept / hold rates, and the mean number of trial captures used.\n")
    pairs = [f"{first}>{second}" for first, second in JUDGE_PAIRS]
    row(["seed, N, search, alignment, variance, c1, kB, kT"] + pairs)
    row(["---"] * (len(pairs) + 1))
    for key, rates in summary["judge_final"].items():
        row([key.replace("/", ", ")]
            + [f"{r['rollback']:.4f} / {r['accept']:.4f} / {r['hold']:.4f}, {r['mean_trial_captures']:.1f}"
               for r in rates.values()])

    lines.append("\n### Judge on the measured captures, all settings (4,000 runs per cell)\n")
    lines.append("Each cell: rollback / accept / hold rates, and the mean number of trial captures used.\n")
    pairs = [f"{first}>{second}" for first, second in JUDGE_PAIRS]
    row(["seed, N, search, alignment, variance, c1, kB, kT"] + pairs)
    row(["---"] * (len(pairs) + 1))
    for key, rates in summary["judge"].items():
        row([key.replace("/", ", ")]
            + [f"{r['rollback']:.3f} / {r['accept']:.3f} / {r['hold']:.3f}, {r['mean_trial_captures']:.1f}"
               for r in rates.values()])


# Main

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/judge_scatter")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seeds", type=int, nargs="*", default=list(SEEDS))
    parser.add_argument("--runs", type=int, default=4000, help="judge runs per case")
    parser.add_argument("--extra-delay", type=float, default=0.0,
                        help="fractional delay in samples added to the PA output, on top of the loop's own")
    parser.add_argument("--final-runs", type=int, default=20000, help="judge runs per case of the proposal")
    parser.add_argument("--long-trial", type=int, default=16, help="also judge with this many trial captures")
    parser.add_argument("--reuse", action="store_true", help="take the captures of an earlier run from --out")
    args = parser.parse_args()
    global EXTRA_DELAY, HELD_PHASES
    EXTRA_DELAY = args.extra_delay
    shift = int(round(EXTRA_DELAY * 64))
    HELD_PHASES = tuple(range(shift - 1, shift + 7))
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    started = time.time()

    if args.reuse:
        saved = np.load(out / "captures.npy", allow_pickle=True)[()]
        placement, data = saved["placement"], saved["data"]
    else:
        with ProcessPoolExecutor(max_workers=min(args.jobs, 3)) as pool:
            placement = dict(zip(args.seeds, pool.map(place_banks, args.seeds)))
            for seed, placed in placement.items():
                banks = {name: (round(b["weight"], 4), f"{b['model_nmse']:.4e}") for name, b in placed["banks"].items()}
                print(f"seed {seed}: sigma(8192) {placed['sigma']:.3e}, target {placed['target']:.3e}, identity "
                      f"{placed['identity_nmse']:.4e}, adapted {placed['adapted_nmse']:.4e}, banks {banks}", flush=True)
            jobs = [(seed, name, placement[seed]["banks"][name]["coefs"])
                    for seed in args.seeds for name in BANK_LEVELS]
            data = {seed: {} for seed in args.seeds}
            for seed, name, runs, seconds in pool.map(bank_job, jobs):
                data[seed][name] = runs
                print(f"seed {seed} bank {name}: {seconds:.0f} s", flush=True)
        np.save(out / "captures.npy", dict(placement=placement, data=data), allow_pickle=True)

    summary = {"placement": {}, "parts": {}, "gap": {}}
    floors = {}
    for seed in args.seeds:
        floors[seed] = noise_floor(np.random.default_rng(seed + 500))
        placed = placement[seed]
        summary["placement"][seed] = dict(
            sigma=placed["sigma"], target=placed["target"], identity=placed["identity_nmse"],
            adapted=placed["adapted_nmse"], noise_power=floors[seed], noise_power_expected=16 * (noise_codes() + 1 / 6),
            banks={name: dict(weight=b["weight"], model_nmse=b["model_nmse"]) for name, b in placed["banks"].items()})
        for name in BANK_LEVELS:
            for length in LENGTHS:
                for search in ("current", "normalized"):
                    summary["parts"][f"{seed}/{name}/{length}/{search}"] = summarize(data[seed][name][length],
                                                                                     floors[seed], search)
        for name in ("identity", "base", "worse_2dB") if not EXTRA_DELAY else ():
            run = data[seed][name][8192]
            steps, scan = gap_steps(seed, placed["banks"][name]["coefs"], run["free"][:, DRAWS, 2])
            steps["model_nmse of the review cases"] = placed["banks"][name]["model_nmse"]
            steps["design, noise off, 64 windows"] = float(nmse_of(run["free"][:, DRAWS, 5:10], 0.0)[0].mean())
            steps["design, noisy, corrected, 256 captures"] = float(
                nmse_of(run["free"][:, :DRAWS, 5:10], floors[seed])[0].mean())
            summary["gap"][f"{seed}/{name}"] = dict(steps=steps, delay_scan=scan)
        print(f"seed {seed} summarized at {time.time() - started:.0f} s", flush=True)
    summary["judge"] = judge_table(data, args.seeds, floors, args.runs)
    if args.long_trial:
        summary["judge"].update(judge_table(data, args.seeds, floors, args.runs, args.long_trial))
    summary["judge_final"] = judge_final(data, args.seeds, floors, args.final_runs)
    summary["seconds"] = time.time() - started
    with open(out / "summary.json", "w") as handle:
        json.dump(summary, handle, indent=1, default=float)
    (out / "tables.md").write_text(markdown(summary, args.seeds))
    print(f"done in {summary['seconds']:.0f} s, results in {out / 'summary.json'}")


if __name__ == "__main__":
    main()
