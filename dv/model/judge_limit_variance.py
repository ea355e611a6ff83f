#!/usr/bin/env python3
"""Judge sweep cells with the trial's scatter term taken at the limit in the reject test, beside the judge of the specification."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import judge_sweep as sweep  # noqa: E402
from mtp_model import coef  # noqa: E402
from mtp_model.coef import CoefModel, Verdict  # noqa: E402

CELL_CASES = ("worse_2dB", "unchanged")


class LimitVarianceModel(CoefModel):
    """The judge of the specification, except that a trial above the limit is tested for a reject
    with its scatter term taken at the limit instead of at each capture's own x.

    A reject tests whether the trial mean lies above the limit, so we take the variance that a
    trial at the limit would have. The accept test and the variance sums that an accepted trial
    passes on to the baseline are those of the specification. The model keeps the sum of sigma
    squared of the trial's captures beside V, which the manager does not keep today."""

    def __init__(self, chains=1):
        super().__init__(chains)
        self.noise = {}

    def judge(self, chain, nmse, sigma, length, scatter):
        state = self.chains[chain]
        trial = state.trial
        nmse, sigma, scatter = np.float32(nmse), np.float32(sigma), np.float32(scatter)
        if trial is None or state.baseline is None or not (np.isfinite(nmse) and np.isfinite(sigma)):
            return super().judge(chain, nmse, sigma, length, scatter)
        owner, noise = self.noise.get(chain, (None, 0.0))
        if owner is not trial:
            noise = 0.0
        noise += float(sigma) ** 2
        self.noise[chain] = (trial, noise)

        trial.take(nmse, state.variance_of(nmse, sigma, length, scatter))
        trial_mean = float(trial.mean())
        base_mean = float(state.baseline.mean())
        limit = float(coef.MEAN_LIMIT) * base_mean
        weighted = float(coef.VARIANCE_WEIGHT) * float(state.baseline.variance())
        difference = trial_mean - limit
        own = float(trial.variance()) + weighted
        relative = float(scatter) * limit
        at_limit = relative * relative * float(coef.LENGTH_SCALE[int(length)]) / trial.count \
            + noise / trial.count**2 + weighted
        if difference > 0 and difference * difference > 9 * at_limit:
            self.rollback(chain)
            return Verdict.ROLLBACK
        if difference < 0 and difference * difference > 9 * own:
            state.good = state.trial_coefs.copy()
            state.good_bank = state.active_bank
            state.baseline = state.trial
            state.trial = None
            return Verdict.SOLVE
        if trial.count >= coef.MAX_TRIAL:
            self.rollback(chain)
            state.hold = state.baseline.count >= coef.MAX_BASELINE
        return Verdict.HOLD


def chain_task(args):
    """Both judges on the same captures of one chain, with a fresh and a grown baseline."""
    seed, level, case, length, mixed, placement, value = args
    source = sweep.Source(seed, level, case, length, mixed, placement)
    runs = {}
    for rule, model in (("specification", CoefModel), ("limit", LimitVarianceModel)):
        sweep.CoefModel = model
        for size in sweep.BASELINES:
            runs[(rule, size)] = sweep.run_chain(source, value, length, sweep.BASELINES[size])["outcome"]
    sweep.CoefModel = CoefModel
    return (level, case, length, mixed), runs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--placement", default="build/judge_sweep/placement.npy",
                        help="bank placement of an earlier make judge-sweep")
    parser.add_argument("--out", default="build/judge_limit_variance")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=32)
    parser.add_argument("--lengths", type=int, nargs="+", default=[2048])
    args = parser.parse_args()
    placement = np.load(args.placement, allow_pickle=True)[()]
    value = float(coef.SCATTER_RESET)
    started = time.time()
    tasks = [(seed, level, case, length, mixed, placement, value)
             for level in sweep.LEVELS for case in CELL_CASES for seed in range(args.seeds)
             for length in args.lengths for mixed in (False, True)]
    tasks.sort(key=lambda task: (task[1], task[2], task[0] % len(sweep.WAVEFORMS), task[0]))
    totals = {}
    with ProcessPoolExecutor(max_workers=min(args.jobs, 3)) as pool:
        for done, (key, runs) in enumerate(pool.map(chain_task, tasks, chunksize=4), 1):
            for (rule, size), outcome in runs.items():
                cell = totals.setdefault(key + (size, rule), {})
                cell[outcome] = cell.get(outcome, 0) + 1
            if done % 32 == 0:
                print(f"{done} of {len(tasks)} chains, {time.time() - started:.0f} s", flush=True)

    lines = ["| baseline bank | baseline | captures | N | trial bank | judge | accept | rollback, reject | undecided (hold) |",
             "| --- | --- | --- | --- | --- | --- | --- | --- | --- |"]
    for (level, case, length, mixed, size, rule), cell in sorted(totals.items()):
        chains = sum(cell.values())
        share = {name: 100 * cell.get(name, 0) / chains for name in ("accept", "rollback", "hold")}
        lines.append(f"| {level} | {size} ({sweep.BASELINES[size]}) | {'mixed' if mixed else 'clean'} | {length} | "
                     f"{case} | {rule} | {share['accept']:.0f}% | {share['rollback']:.0f}% | {share['hold']:.0f}% |")
    text = "\n".join(lines) + f"\n\n{len(tasks)} chains in {time.time() - started:.0f} s\n"
    print(text)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "tables.md").write_text(text)


if __name__ == "__main__":
    main()
