#!/usr/bin/env python3
"""Judge sweep: the model's judge on chains of model captures at 30 dB feedback SNR.

A chain forms its baseline from the bank on air, lets it reach its size, and then judges one
trial of another bank until the trial is accepted, rolled back with a reject, or rolled back
undecided at its eighth capture (hold). The captures come from judge_scatter.py. The accept rate
of the worse banks, too rare for the sweep's seeds, is estimated on many chains of pooled captures.
"""

import argparse
import json
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np
from scipy.optimize import minimize_scalar
from scipy.stats import beta

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import judge_scatter as scatter  # noqa: E402
from mtp_model import align, coef, engine, pa  # noqa: E402
from mtp_model.coef import Cause, CoefModel, End, Verdict  # noqa: E402

WAVEFORMS = (72, 172)
LENGTHS = (2048, 8192)
CAP_LEN = {2048: 0, 4096: 1, 8192: 2}
CASES = {"unchanged": 0.0, "worse_0.5dB": 0.5, "worse_1.2dB": 1.2, "worse_1.5dB": 1.5, "worse_2dB": 2.0,
         "better_3dB": -3.0}
# The seed of a chain takes the case's place in this tuple, so adding a case keeps every other
# chain's captures and the exported chains with them.
SEED_ORDER = ("unchanged", "worse_0.5dB", "worse_2dB", "better_3dB", "worse_1.2dB", "worse_1.5dB")
WINDOWS = 128
# Baseline banks in units of 2 r / sqrt(count) of an 8,192-sample capture, the NMSE task's sigma
# up to release 1.1, which keeps the banks where the earlier sweeps put them, and the identity bank.
LEVELS = {"12sigma": 12.0, "40sigma": 40.0, "identity": None}
# A fresh chain puts its first trial on air as soon as the baseline forms, and a chain whose
# trials were rolled back has a grown baseline.
BASELINES = {"fresh": 2, "grown": coef.MAX_BASELINE}
MAX_JOBS = 48
SLOTS = 24
ORDERS = (1, 0, 0, 0, 0, 0, 0, 0)

# Impairments as the top-level tests make them, in clocks of two samples
DROP_PERIOD = 397
SATURATE_PERIOD = 509
STEP_SAMPLES = 40
MIXED_KINDS = ("clean", "dropped", "saturated")
MIXED_WEIGHTS = (0.5, 0.25, 0.25)

# A trial more than 1 dB worse must never be accepted, and an unchanged or better one never
# rolled back with a reject.
NO_ACCEPT = ("worse_1.2dB", "worse_1.5dB", "worse_2dB")
NO_ROLLBACK = ("unchanged", "better_3dB")

# The export takes the first seeds of every cell of these cases, and of the others only the
# chains that the noise-only judge gets wrong, up to EXPORT_OTHER_LIMIT in all.
EXPORT_EVERY_CELL = ("unchanged", "worse_0.5dB", "worse_2dB", "better_3dB")
EXPORT_OTHER_LIMIT = 30

# Accept rate of the worse banks. Each chain draws its windows as the sweep does and one of
# RATE_DRAWS noise draws per window from a pool of clean captures, which makes many chains cheap.
RATE_CASES = ("worse_1.2dB", "worse_1.5dB", "worse_2dB")
RATE_DRAWS = 8
RATE_CHAINS = 10_000
RATE_BATCH = 500


# True NMSE and bank placement

def true_nmse(waveform, coefs):
    """Noise-free NMSE of the bank over the model span, at the best fractional delay."""
    z, clean = scatter.run_chain(waveform, coefs, scatter.MODEL_STROBES)
    margin = 256
    first, span = scatter.MODEL_FIRST, scatter.MODEL_SPAN
    u = z[first - margin : first + span + margin]
    y = clean[first : first + span]

    def at(delay):
        return scatter.float_nmse(align.fractional_delay(u, delay)[margin:-margin], y)

    scan = {p: at(p / 64) for p in range(-4, 12)}
    best = min(scan, key=scan.get)
    if best in (-4, 11):
        raise ValueError(f"the best delay {best}/64 is at the edge of the scan")
    fine = minimize_scalar(at, bounds=((best - 1) / 64, (best + 1) / 64), method="bounded",
                           options=dict(xatol=1e-5))
    return min(float(fine.fun), scan[best])


def weight_for(waveform, adapted, target, low=0.0, high=1.0):
    for _ in range(14):
        middle = (low + high) / 2
        if true_nmse(waveform, scatter.blend(adapted, middle)) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def place(args):
    """Banks of one waveform and baseline level: the baseline bank and the trials around it."""
    wave, level = args
    waveform = scatter.carriers(wave)
    adapted = scatter.adapted_set(waveform)
    _, power = scatter.model_nmse(waveform, coef.identity_set())
    ratio = 16 * scatter.noise_codes() / (16 * pa.FEEDBACK_SCALE**2 * power)
    sigma = 2 * ratio / np.sqrt(scatter.SIGMA_SAMPLES - 7 - scatter.LOOP_LAG)
    sigmas = LEVELS[level]
    base_weight = 0.0 if sigmas is None else weight_for(waveform, adapted, sigmas * sigma)
    base = scatter.blend(adapted, base_weight)
    base_nmse = true_nmse(waveform, base)
    banks = {"baseline": dict(weight=base_weight, coefs=base, nmse=base_nmse)}
    for name, change in CASES.items():
        if change == 0.0:
            banks[name] = dict(banks["baseline"])
            continue
        target = base_nmse * 10 ** (change / 10)
        if change > 0:
            # A bank worse than the identity one has a weight below zero, away from the adapted set
            low = 0.0
            if true_nmse(waveform, scatter.blend(adapted, low)) <= target:
                low = -1.0
                if true_nmse(waveform, scatter.blend(adapted, low)) <= target:
                    raise ValueError(f"no bank {change} dB worse than the {level} bank above weight {low}")
            weight = weight_for(waveform, adapted, target, low=low, high=base_weight)
        else:
            weight = weight_for(waveform, adapted, target, low=base_weight)
        coefs = scatter.blend(adapted, weight)
        banks[name] = dict(weight=weight, coefs=coefs, nmse=true_nmse(waveform, coefs))
    samples = len(scatter.run_chain(waveform, base)[0])
    return (wave, level), dict(sigma=sigma, banks=banks, samples=samples, base_sigmas=base_nmse / sigma)


# Captures

_chains = {}


def bank_output(wave, level, name, coefs):
    """(z, scaled PA output, noise power register) of a bank, kept per process."""
    key = (wave, level, name)
    if key not in _chains:
        z, clean = scatter.run_chain(scatter.carriers(wave), coefs)
        floor = scatter.noise_floor(np.random.default_rng(wave + 500))
        if len(_chains) >= 4:
            _chains.pop(next(iter(_chains)))
        _chains[key] = (z, clean * pa.FEEDBACK_SCALE, floor)
    return _chains[key]


def make_capture(output, start, length, kind, rng):
    """(cause, x, sigma) of one capture of the given kind."""
    z, scaled, floor = output
    first = start - scatter.LOOP_LAG
    assert first >= 0 and start + length <= len(z)
    feedback = scaled
    dropped = None
    clocks = np.arange(length) // 2
    if kind == "saturated":
        # Every hit sample is driven past full scale, so it clips and is marked. A fixed gain
        # would leave small samples unclipped and unmarked, which is a corrupted capture.
        feedback = scaled[: first + length].copy()
        hit = (clocks - rng.integers(SATURATE_PERIOD)) % SATURATE_PERIOD == 0
        window = feedback[first : first + length]
        window[hit] = 2 * pa.FEEDBACK_MAX * (np.where(window[hit].real < 0, -1, 1)
                                              + 1j * np.where(window[hit].imag < 0, -1, 1))
    elif kind == "dropped":
        dropped = (clocks - rng.integers(DROP_PERIOD)) % DROP_PERIOD == 0
    elif kind == "misaligned":
        at = int(rng.integers(length // 4, 3 * length // 4))
        feedback = scaled[: first + length].copy()
        feedback[first + at : first + length] = scaled[first + at - STEP_SAMPLES : first + length - STEP_SAMPLES]
    noise = np.sqrt(scatter.noise_codes() / 2) * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    cap = scatter.capture(z, feedback, start, length, noise, dropped)
    result = align.align(cap, scatter.LAG_RANGE, scatter.case.CONF_THRESHOLD)
    if result.cause != align.CAUSE_NONE:
        return int(result.cause), 0.0, 0.0
    task = engine.nmse_task(result.syu_re, result.syu_im, result.suu, result.syy, result.count, floor)
    return 0, float(np.float32(task.nmse)), float(np.float32(task.sigma))


class Source:
    """Captures of one chain, made when the judge first asks for them, so every scatter value sees
    the same sequence."""

    def __init__(self, seed, level, case, length, mixed, placement):
        self.wave = WAVEFORMS[seed % len(WAVEFORMS)]
        self.level = level
        self.length = length
        placed = placement[(self.wave, level)]
        self.banks = placed["banks"]
        self.case = case
        # The 12-sigma cells keep the seeds they had before the other levels were added
        key = [seed, SEED_ORDER.index(case), length, int(mixed)]
        if list(LEVELS).index(level):
            key.append(list(LEVELS).index(level))
        rng = np.random.default_rng(key)
        starts = scatter.window_starts(placed["samples"], length, WINDOWS)
        order = rng.permutation(WINDOWS)
        picks = order[: 2 * SLOTS]
        self.starts = {"baseline": starts[picks[:SLOTS]], "trial": starts[picks[SLOTS:]]}
        self.kinds = {}
        for phase in ("baseline", "trial"):
            kinds = ["clean"] * SLOTS
            if mixed:
                kinds = list(rng.choice(MIXED_KINDS, size=SLOTS, p=MIXED_WEIGHTS))
            self.kinds[phase] = kinds
        if mixed:
            # One delay step per chain, among the captures that every chain takes
            phase = ("baseline", "trial")[int(rng.integers(2))]
            self.kinds[phase][int(rng.integers(1, 6))] = "misaligned"
        self.seeds = {phase: rng.integers(1 << 62, size=SLOTS) for phase in ("baseline", "trial")}

        # A baseline that keeps clearing needs more captures. They are drawn after the first
        # SLOTS, so the chains that never needed them keep their captures.
        extra = np.array_split(order[2 * SLOTS :], 2)
        for phase, windows in zip(("baseline", "trial"), extra):
            self.starts[phase] = np.concatenate([self.starts[phase], starts[windows]])
            kinds = ["clean"] * len(windows)
            if mixed:
                kinds = list(rng.choice(MIXED_KINDS, size=len(windows), p=MIXED_WEIGHTS))
            self.kinds[phase] += kinds
            self.seeds[phase] = np.concatenate([self.seeds[phase], rng.integers(1 << 62, size=len(windows))])
        self.made = {}

    def get(self, phase, index):
        if (phase, index) not in self.made:
            name = "baseline" if phase == "baseline" or self.case == "unchanged" else self.case
            bank = self.banks[name]
            output = bank_output(self.wave, self.level, name, bank["coefs"])
            kind = self.kinds[phase][index]
            rng = np.random.default_rng(int(self.seeds[phase][index]))
            cause, x, sigma = make_capture(output, int(self.starts[phase][index]), self.length, kind, rng)
            if (kind == "misaligned") != (cause != align.CAUSE_NONE):
                raise AssertionError(f"a {kind} capture ended alignment with cause {cause}")
            self.made[(phase, index)] = dict(kind=kind, cause=cause, x=x, sigma=sigma)
        return self.made[(phase, index)]


# The chain

def run_chain(source, scatter_value, length, baseline_captures):
    """Jobs of one chain until its trial is decided, with the ends the model gives.

    Until the baseline has baseline_captures captures, each job that goes on to the solve has
    its solve fail (a pivot reject, whose count is then cleared by an unfreeze), so that no
    trial goes on air and the next job adds a capture to the baseline.
    """
    model = CoefModel()
    model.enable(0, 0)
    state = model.chains[0]
    used = {"baseline": 0, "trial": 0}
    jobs = []
    outcome = "undecided"
    trial_captures = 0
    while len(jobs) < MAX_JOBS:
        phase = "trial" if state.trial is not None else "baseline"
        index = used[phase]
        used[phase] += 1
        capture = source.get(phase, index)
        job = dict(phase=phase, index=index, kind=capture["kind"], cause=capture["cause"], x=capture["x"],
                   sigma=capture["sigma"])
        decided = None
        if capture["cause"]:
            end, cause = End.REJECT, Cause(capture["cause"])
        else:
            count = state.trial.count + 1 if state.trial is not None else 0
            verdict = model.judge(0, capture["x"], capture["sigma"], length, scatter_value)
            end, cause = End.UPDATE, Cause.NONE
            if verdict == Verdict.CAPTURE:
                end, cause = End.REJECT, Cause.CAPTURE
            elif verdict == Verdict.MEASURE:
                end = End.MEASURE
            elif verdict == Verdict.ROLLBACK:
                end, cause = End.REJECT, Cause.ROLLBACK
                decided = "rollback"
            elif verdict == Verdict.HOLD:
                end = End.HOLD
                if state.trial is None:
                    decided = "hold"
            elif phase == "trial":
                decided = "accept"
            elif state.baseline.count < baseline_captures:
                end, cause = End.REJECT, Cause.PIVOT
            if decided:
                trial_captures = count
            if end == End.UPDATE:
                model.update(0, np.zeros((coef.MAX_COEFS, 2), dtype=np.float32), 0, ORDERS)
        model.end(0, end, cause)
        if cause == Cause.PIVOT:
            model.unfreeze(0)
        job.update(end=int(end), end_cause=int(cause))
        jobs.append(job)
        if state.frozen:
            outcome = "frozen"
            break
        if decided:
            outcome = decided
            break
    baseline = state.baseline.count if state.baseline is not None else 0
    return dict(outcome=outcome, trial_captures=trial_captures, jobs=jobs, baseline=baseline)


def chain_task(args):
    seed, level, case, length, mixed, placement, values = args
    source = Source(seed, level, case, length, mixed, placement)
    runs = {(value, size): run_chain(source, value, length, BASELINES[size]) for value in values for size in BASELINES}
    runs["source"] = source.made
    return (seed, level, case, length, mixed), runs


# Tables

def violations(case, outcome):
    found = []
    if outcome in ("frozen", "undecided"):
        found.append(outcome)
    if case in NO_ACCEPT and outcome == "accept":
        found.append("accepted")
    if case in NO_ROLLBACK and outcome == "rollback":
        found.append("rolled back")
    return found


def summarize(results, value, seeds):
    rows = []
    failures = []
    for level in LEVELS:
        for size in BASELINES:
            for mixed in (False, True):
                for length in LENGTHS:
                    for case in CASES:
                        row, failed = summary_row(results, value, seeds, level, size, mixed, length, case)
                        rows.append(row)
                        failures += failed
    return rows, failures


def summary_row(results, value, seeds, level, size, mixed, length, case):
    runs = [results[(seed, level, case, length, mixed)][(value, size)] for seed in seeds]
    row = dict(level=level, size=size, case=case, length=length, mixed=mixed, chains=len(runs))
    for outcome in ("accept", "rollback", "hold", "frozen", "undecided"):
        chosen = [run for run in runs if run["outcome"] == outcome]
        row[outcome] = len(chosen) / len(runs)
        counts = [run["trial_captures"] for run in chosen]
        row[f"{outcome}_captures"] = (float(np.mean(counts)), max(counts)) if counts else None
    row["jobs"] = float(np.mean([len(run["jobs"]) for run in runs]))
    decided = [run["trial_captures"] for run in runs if run["outcome"] in ("accept", "rollback")]
    row["decision_captures"] = float(np.mean(decided)) if decided else None
    row["early_accept"] = sum(run["outcome"] == "accept" and run["trial_captures"] < coef.MAX_TRIAL
                              for run in runs) / len(runs)
    row["failed_seeds"] = []
    failures = []
    for seed, run in zip(seeds, runs):
        found = violations(case, run["outcome"])
        if found:
            row["failed_seeds"].append(seed)
            failures.append(f"c = {value:g}, {level} bank, {size} baseline, {case}, N = {length}, "
                            f"{'mixed' if mixed else 'clean'}, seed {seed}: " + ", ".join(found))
    return row, failures


def table(rows):
    def captures(entry):
        return "-" if entry is None else f"{entry[0]:.1f} ({entry[1]})"

    lines = ["| baseline bank | baseline | captures | N | trial bank | chains | accept | rollback, reject | "
             "undecided (hold) | captures to accept | captures to roll back | captures per decision | failed seeds |",
             "| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |"]
    for row in rows:
        frozen = row["frozen"] + row["undecided"]
        lines.append(
            f"| {row['level']} | {row['size']} ({BASELINES[row['size']]}) | {'mixed' if row['mixed'] else 'clean'} | {row['length']} | {row['case']} | {row['chains']} | "
            f"{100 * row['accept']:.0f}% | {100 * row['rollback']:.0f}% | {100 * row['hold']:.0f}%"
            + (f" (+{100 * frozen:.0f}% frozen or undecided)" if frozen else "")
            + f" | {captures(row['accept_captures'])} | {captures(row['rollback_captures'])} | "
            + ("-" if row["decision_captures"] is None else f"{row['decision_captures']:.1f}")
            + f" | {' '.join(str(s) for s in row['failed_seeds']) or '-'} |")
    return "\n".join(lines)


# Aims at 2,048 samples with a grown baseline
AIM_EARLY_ACCEPT = 0.95
AIM_REJECT = 0.5


def aims(rows):
    """A bank 3 dB better accepted before its eighth capture, and one 2 dB worse rolled back with a reject."""
    lines = ["| baseline bank | captures | 3 dB better accepted before capture 8 | aim | "
             "2 dB worse rolled back with a reject | aim |",
             "| --- | --- | --- | --- | --- | --- |"]
    missed = 0
    for level in LEVELS:
        for mixed in (False, True):
            picked = {row["case"]: row for row in rows if row["level"] == level and row["size"] == "grown"
                      and row["mixed"] == mixed and row["length"] == 2048}
            early = picked["better_3dB"]["early_accept"]
            reject = picked["worse_2dB"]["rollback"]
            met = (early >= AIM_EARLY_ACCEPT, reject >= AIM_REJECT)
            missed += met.count(False)
            lines.append(f"| {level} | {'mixed' if mixed else 'clean'} | {100 * early:.0f}% | "
                         f"{'met' if met[0] else 'missed'} | {100 * reject:.0f}% | {'met' if met[1] else 'missed'} |")
    return "\n".join(lines), missed


# Test input for the coefficient manager unit

def export(path, results, placement, seeds, values, per_cell, failing_per_cell):
    """Chains of the sweep for the unit test: the first seeds of every cell, and in each cell up to
    failing_per_cell more on which the noise-only judge breaks the outcome rule.

    Cases outside EXPORT_EVERY_CELL add one such failing chain per cell, an accept if there is one,
    spread over the cells and at most EXPORT_OTHER_LIMIT in all, after the others."""
    reference, noise_only = values[0], 0.0
    chains = []
    others = []
    for level in LEVELS:
        for size, captures in BASELINES.items():
            for mixed in (False, True):
                for length in LENGTHS:
                    for case in CASES:
                        runs = {seed: results[(seed, level, case, length, mixed)] for seed in seeds}
                        failing = [seed for seed in seeds if violations(case, runs[seed][(noise_only, size)]["outcome"])]
                        if case in EXPORT_EVERY_CELL:
                            chosen = seeds[:per_cell] + [seed for seed in failing if seed not in seeds[:per_cell]][:failing_per_cell]
                            target = chains
                        else:
                            accepted = [seed for seed in failing if runs[seed][(noise_only, size)]["outcome"] == "accept"]
                            chosen = (accepted or failing)[:1]
                            target = others
                        for seed in sorted(chosen):
                            run = runs[seed][(reference, size)]
                            made = runs[seed]["source"]
                            target.append(dict(
                                seed=seed, level=level, case=case, length=length, cap_len=CAP_LEN[length],
                                mixed=mixed, baseline_captures=captures, noise_only_fails=seed in failing,
                                captures={phase: [dict(kind=str(c["kind"]), cause=c["cause"], x=c["x"], sigma=c["sigma"])
                                                  for (p, _), c in sorted(made.items()) if p == phase]
                                          for phase in ("baseline", "trial")},
                                ends=[[job["end"], job["end_cause"]] for job in run["jobs"]],
                                outcome=run["outcome"],
                                noise_only_outcome=runs[seed][(noise_only, size)]["outcome"]))
    if others:
        picks = np.linspace(0, len(others) - 1, min(EXPORT_OTHER_LIMIT, len(others))).round().astype(int)
        chains += [others[index] for index in np.unique(picks)]
    data = dict(
        generated_by="dv/model/judge_sweep.py --export, run by make judge-sweep; do not edit",
        scatter=reference, no_accept=list(NO_ACCEPT), no_rollback=list(NO_ROLLBACK),
        true_nmse={f"{wave}/{level}": {name: bank["nmse"] for name, bank in placed["banks"].items()}
                   for (wave, level), placed in placement.items()},
        chains=chains)
    Path(path).write_text(json.dumps(data, indent=1) + "\n")
    return len(chains), sum(chain["noise_only_fails"] for chain in chains)


# Accept rate on pooled captures

POOL_BANKS = ("baseline",) + RATE_CASES


def pool_task(args):
    """x and sigma of clean captures of one bank, draws noise draws at each window."""
    wave, level, name, length, placement, draws = args
    placed = placement[(wave, level)]
    output = bank_output(wave, level, name, placed["banks"][name]["coefs"])
    starts = scatter.window_starts(placed["samples"], length, WINDOWS)
    rng = np.random.default_rng([wave, list(LEVELS).index(level), POOL_BANKS.index(name), length, draws])
    nmse = np.zeros((WINDOWS, draws))
    sigma = np.zeros((WINDOWS, draws))
    for window, start in enumerate(starts):
        for draw in range(draws):
            cause, nmse[window, draw], sigma[window, draw] = make_capture(output, int(start), length, "clean", rng)
            if cause:
                raise AssertionError(f"a clean capture of the {name} bank ended alignment with cause {cause}")
    return (wave, level, name, length), (nmse, sigma)


class PoolSource:
    """Captures of one chain from the pools: distinct windows in the chain, as Source picks them, and a
    random noise draw at each."""

    def __init__(self, seed, level, case, length, pools):
        self.wave = WAVEFORMS[seed % len(WAVEFORMS)]
        rng = np.random.default_rng([seed, SEED_ORDER.index(case), length, list(LEVELS).index(level), 99])
        order = rng.permutation(WINDOWS)
        half = WINDOWS // 2
        self.windows = {"baseline": order[:half], "trial": order[half:]}
        self.pools = {"baseline": pools[(self.wave, level, "baseline", length)],
                      "trial": pools[(self.wave, level, case, length)]}
        draws = self.pools["baseline"][0].shape[1]
        self.draws = {phase: rng.integers(draws, size=half) for phase in ("baseline", "trial")}

    def get(self, phase, index):
        window, draw = self.windows[phase][index], self.draws[phase][index]
        nmse, sigma = self.pools[phase]
        return dict(kind="clean", cause=0, x=float(nmse[window, draw]), sigma=float(sigma[window, draw]))


def rate_task(args):
    """Outcome counts of chains first .. first + count - 1 of one rate cell."""
    level, size, length, case, first, count, pools, value = args
    counts = dict(accept=0, rollback=0, hold=0, frozen=0, undecided=0)
    for seed in range(first, first + count):
        source = PoolSource(seed, level, case, length, pools)
        counts[run_chain(source, value, length, BASELINES[size])["outcome"]] += 1
    return (level, size, length, case), counts


def upper_bound(events, trials, confidence=0.95):
    """One-sided upper confidence bound of a rate (Clopper-Pearson)."""
    if events >= trials:
        return 1.0
    return float(beta.ppf(confidence, events + 1, trials - events))


def accept_rates(pool, placement, value, chains, draws):
    """Accept rate of every rate case in every clean cell, from chains on pooled captures."""
    started = time.time()
    pool_args = [(wave, level, name, length, placement, draws)
                 for level in LEVELS for wave in WAVEFORMS for name in POOL_BANKS for length in LENGTHS]
    pools = dict(pool.map(pool_task, pool_args))
    print(f"{len(pools)} capture pools of {WINDOWS} windows and {draws} draws in {time.time() - started:.0f} s",
          flush=True)
    tasks = []
    for level in LEVELS:
        for size in BASELINES:
            for length in LENGTHS:
                for case in RATE_CASES:
                    chosen = {key: pools[key] for key in pools if key[1] == level and key[3] == length}
                    tasks += [(level, size, length, case, first, min(RATE_BATCH, chains - first), chosen, value)
                              for first in range(0, chains, RATE_BATCH)]
    totals = {}
    for key, counts in pool.map(rate_task, tasks):
        total = totals.setdefault(key, dict(accept=0, rollback=0, hold=0, frozen=0, undecided=0))
        for outcome, number in counts.items():
            total[outcome] += number
    print(f"{len(totals) * chains} rate chains in {time.time() - started:.0f} s", flush=True)
    lines = [f"\n### Accept rate on pooled clean captures, ADAPT_JUDGE_SCATTER = {value:g}\n",
             f"{chains} chains per cell. Each chain takes distinct windows of the {WINDOWS} of its waveform and one of "
             f"{draws} noise draws at each, so the rates rest on those windows and draws. The bound is the one-sided "
             "95% upper bound of the accept rate.\n",
             "| baseline bank | baseline | N | trial bank | accept | accept rate | upper bound | rollback, reject | hold |",
             "| --- | --- | --- | --- | --- | --- | --- | --- | --- |"]
    for (level, size, length, case), total in totals.items():
        accepts = total["accept"]
        lines.append(f"| {level} | {size} ({BASELINES[size]}) | {length} | {case} | {accepts} | {accepts / chains:.2e} | "
                     f"{upper_bound(accepts, chains):.2e} | {total['rollback']} | {total['hold']}"
                     + (f" (+{total['frozen'] + total['undecided']} frozen or undecided)"
                        if total["frozen"] + total["undecided"] else "") + " |")
    return "\n".join(lines) + "\n", totals


# Main

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/judge_sweep")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seeds", type=int, default=32, help="chains per case, length and capture mix")
    parser.add_argument("--scatter", type=float, nargs="+", default=[float(coef.SCATTER_RESET), 0.0],
                        help="ADAPT_JUDGE_SCATTER values to judge with, each on the same captures; the run "
                             "passes or fails on the first, the others are for comparison")
    parser.add_argument("--export", help="also write the unit test's chains to this file (needs 0 in --scatter)")
    parser.add_argument("--export-per-cell", type=int, default=2, help="first seeds of every cell in the export")
    parser.add_argument("--export-failing", type=int, default=2,
                        help="further seeds per cell in the export on which the noise-only judge fails")
    parser.add_argument("--reuse", action="store_true", help="take the bank placement of an earlier run from --out")
    parser.add_argument("--rate-chains", type=int, default=RATE_CHAINS,
                        help="chains per cell for the accept rate of the worse banks on pooled captures (0 skips it)")
    parser.add_argument("--rate-draws", type=int, default=RATE_DRAWS, help="noise draws per window in each pool")
    parser.add_argument("--rate-only", action="store_true",
                        help="only the accept rate on pooled captures, with the placement of an earlier run (--reuse)")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    started = time.time()
    values = [float(np.float32(value)) for value in args.scatter]
    seeds = list(range(args.seeds))

    with ProcessPoolExecutor(max_workers=min(args.jobs, 3)) as pool:
        saved = out / "placement.npy"
        if args.reuse:
            placement = np.load(saved, allow_pickle=True)[()]
        else:
            placement = dict(pool.map(place, [(wave, level) for level in LEVELS for wave in WAVEFORMS]))
            np.save(saved, placement, allow_pickle=True)
        for (wave, level), placed in placement.items():
            banks = ", ".join(f"{name} {bank['nmse']:.4e} (weight {bank['weight']:.4f})"
                              for name, bank in placed["banks"].items())
            print(f"waveform {wave}, {level} ({placed['base_sigmas']:.1f} sigma): sigma(8192) {placed['sigma']:.3e}; "
                  f"true NMSE {banks}", flush=True)
        if args.rate_only:
            rates, _ = accept_rates(pool, placement, values[0], args.rate_chains, args.rate_draws)
            print(rates)
            (out / "rates.md").write_text(rates)
            return
        # Tasks grouped by bank, so each process builds few chain outputs
        tasks = [(seed, level, case, length, mixed, placement, values)
                 for level in LEVELS for case in CASES for seed in seeds for length in LENGTHS for mixed in (False, True)]
        tasks.sort(key=lambda task: (task[1], task[2], task[0] % len(WAVEFORMS), task[0]))
        results = {}
        for key, runs in pool.map(chain_task, tasks, chunksize=8):
            results[key] = runs
            if len(results) % 128 == 0:
                print(f"{len(results)} of {len(tasks)} chains, {time.time() - started:.0f} s", flush=True)
        print(f"{len(results)} chains in {time.time() - started:.0f} s", flush=True)
        rates = ""
        if args.rate_chains:
            rates, _ = accept_rates(pool, placement, values[0], args.rate_chains, args.rate_draws)

    report = []
    failed = False
    for value in values:
        rows, failures = summarize(results, value, seeds)
        verdict = "FAIL" if failures else "PASS"
        if value == values[0]:
            failed = bool(failures)
        report.append(f"\n### ADAPT_JUDGE_SCATTER = {value:g}: {verdict}\n\n{table(rows)}\n")
        aim_table, missed = aims(rows)
        report.append(f"\nAims at 2,048 samples with a grown baseline (3 dB better accepted before its eighth "
                      f"capture in {100 * AIM_EARLY_ACCEPT:.0f}% of chains, 2 dB worse rolled back with a reject in "
                      f"{100 * AIM_REJECT:.0f}%): {missed} missed\n\n{aim_table}\n")
        if failures:
            report.append("Failures:\n\n" + "\n".join(f"- {line}" for line in failures) + "\n")
    text = "".join(report) + rates
    print(text)
    (out / "tables.md").write_text(text)
    with open(out / "results.json", "w") as handle:
        json.dump({"placement": {f"{w}/{level}": {n: dict(nmse=b["nmse"], weight=b["weight"]) for n, b in p["banks"].items()}
                                 for (w, level), p in placement.items()},
                   "chains": {"/".join(map(str, key)): {f"{v}/{size}": dict(outcome=r[(v, size)]["outcome"],
                                                                           trial_captures=r[(v, size)]["trial_captures"],
                                                                           jobs=len(r[(v, size)]["jobs"]))
                                                        for v in values for size in BASELINES}
                              for key, r in results.items()}}, handle, indent=1)
    if args.export:
        if 0.0 not in values:
            raise SystemExit("--export needs the noise-only judge, so --scatter must include 0")
        count, failing = export(args.export, results, placement, seeds, values, args.export_per_cell,
                                args.export_failing)
        print(f"{count} chains written to {args.export}, {failing} of them failing with the noise-only judge")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
